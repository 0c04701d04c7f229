Test plan
=========

We verify Longclaw-MIMO at two levels. The hardest units have testbenches of
their own, and the whole block runs in one top-level testbench that drives case
files through the ports. Expected values come from the bit-exact reference model
in ``dv/model`` or, for the all-zero channel cases of ``dv/top/zero_cases.py``,
from the rule that a zero channel makes every LLR -1. They never come from the
design. Every test is registered in ``dv/tests.mk`` with its seeds, and
``make test`` runs them in the simulator, ``make test-verilator`` in Verilator
and ``make coverage`` in Verilator with line, branch and cover-point coverage.

Top-level testbench
-------------------

``tb_top`` instantiates ``lcw_top_mimo`` with bus-functional models on every
port: an AXI4-Lite host with random delays on each channel and random BREADY and
RREADY, two AXI4-Stream sources with random TVALID, and an LLR sink with random
TREADY and optional long stalls. A case folder in ``dv/tests/cases/top`` holds
the register actions (``regs.txt``), the RX and channel beats, the expected LLR
beats and the run settings (``meta.txt``, with valid and ready percentages,
stall length, latency and measurement requests and the expected ERR_STATUS).
The generator ``dv/model/gen_top_cases.py`` writes the cases from the model.
A job's first beat on each input waits for the commit of its tag, as the
interface requires.

A test is one case under one scenario.

=============  ==================================================================
Scenario       Sequence
=============  ==================================================================
plain          The case once, then the final register checks
reset          Reset after a quarter of the LLR beats with STATUS reads in
               flight, then requests on every port in the first cycle after
               reset, then the whole case again
flush_output   Output stalled with the second beat of a two-beat group on the
               bus, flush, then the whole case again
flush_gap      RX stopped halfway through the first job (on an odd count, so an
               SFBC job has an even RE waiting), the output drained, flush, then
               the whole case again
flush_channel  Channel stream stopped after the first beat of a packet, flush,
               then the whole case again
=============  ==================================================================

Every run checks the following.

* Every LLR beat matches ``expected.txt`` (TDATA under TKEEP, TKEEP, TUSER and
  TLAST), and no beat is missing or extra.
* Framing follows the descriptor of the job at the output: tag, RE index in
  order, TKEEP, end-of-group, TLAST on the last RE or with the error flag, and a
  closing beat after a flush only while a packet is open. No LLR is zero, none
  exceeds the clip, and every LLR of a fill RE is -1.
* With the output not back-pressured, the last beat of every group leaves
  exactly 137 cycles after its RE's handshake (134 after the odd RE for an SFBC
  pair with a gap), and the two beats of a group go in consecutive cycles.
* RX admissions keep one phase of the three-cycle slot, and at most 64 REs are
  admitted and not yet out.
* Protocol assertions: presented beats and requests hold until taken, outputs
  are known, no port takes a transfer in reset, in the cycle after it or during
  a flush, and responses match requests.
* Every register action gets the response ``regs.txt`` expects. At the end, ID
  reads back, ERR_STATUS matches ``meta.txt``, IRQ_STATUS.ERROR is set exactly
  when ERR_STATUS is not zero, ``o_irq`` is low until ERROR is enabled in
  IRQ_ENABLE and then follows it.
* A watchdog ends a run that exceeds its cycle budget.

Measurements are printed as ``MEASURE`` lines and checked where ``meta.txt``
asks for them: latency (``lat``), admission rate (at most 3.0 cycles per RE in
steady state), channel-group latency (at most 200 cycles) and QR rate (a group
every 18 cycles).

Clock gating
~~~~~~~~~~~~

Every top-level run also checks the clock gates. A probe bound into each
``lcw_clock_gate`` samples its enable at the rising edge, and ``tb_top_gates``
holds the gate table of the design's clock gating section: every instance by
path, its group and the cycles after the RX handshake in which it may open. A
gate in the design that the table lacks, or a gate of the table that the design
lacks, fails the run, and so does an enable that is unknown out of reset.

An open cycle of a search gate belongs to the RE whose handshake lies one of the
gate's offsets earlier on the admission grid, because the offsets of a gate
differ modulo 3. When the RE's last offset has passed, the monitor compares the
cycles each gate opened with the cycles that the gating rule gives for the RE's
context, and a difference fails the run with the RE, the gate, and the seen and
expected counts, followed by the counts of the groups that differ. The
expected cycles of each group, summed over its gates, must also match the
specification's per-group formula, which checks the gate table itself. The context
comes from the reference model, not from the design: ``gates.txt`` in each case
folder gives, for every RE the case sends, its mode, rank, antennas, the
modulation at each tree position after the group's ordering, the candidate count
of the top modulation and the RE's SFBC role. ``dv/model/gen_gate_cases.py``
writes it by replaying the case's own register, RX and channel files through the
model, which must reproduce ``expected.txt`` first. A case folder without
``gates.txt`` fails every run on it, so the command runs again with
``--counts-only`` whenever a top case is added or written anew.

The three LLR gates stay open over windows that overlap between neighbouring
REs. Each of their open cycles must lie in the window of an RE whose context
opens it there, and each RE must see the gate open in every cycle of its own
window. A fill RE has no handshake. It takes the first slot that opens search
gates without one, or, when its job does not search, the slot that the combining
gate's window gives. It has no group either, and the specification does not say
which modulation each of its tree positions carries, so the monitor accepts the
first order of the job's layer modulations that explains every gate and prints
it when it differs from the model's. REs in flight at a flush are checked only for opening no
cycle outside the rule, and REs in flight at a reset are not checked. Open cycles
during reset and in the cycle after it are ignored.

The monitor prints the share of lane cycles gated per class of RE (mode, rank
and the top modulation's L total) as ``MEASURE gate_lane_share`` lines. The lane
gates are those of ``top_lane``, ``lower_in``, ``lower_pos``, ``lower_wait``,
``chyp_flip_lane``, ``chyp_redetect_a`` and ``chyp_redetect_b``, which have
2,056 lane cycles per RE. ``make gate-share`` runs ``top_gate_share`` and tabulates
these lines.

Unit testbenches
----------------

======  ===========  ============================================================
Test    Testbench    Coverage
======  ===========  ============================================================
ram     tb_ram       RAM wrappers in flop and macro builds against reference
                     contents, clock gate edges
regs    tb_regs      ``lcw_regs`` and ``lcw_ctrl`` against a register model:
                     reset values, unmapped addresses, WSTRB, AW and W in every
                     order, read and write in one cycle, W1C meeting a set, every
                     commit check, shadow pending and BUSY, commit meeting a job's
                     end, flush, reset under traffic, the slot line and credits,
                     and random traffic
qr      tb_qr        ``lcw_qr`` against the model's records of ``qr.txt``: records
                     bit-exact, R diagonal, shift and reconstruction bound, QR
                     latency and rate, a full store, flush and reset in
                     mid-traffic
chyp    tb_chyp      ``lcw_chyp`` against the model's REs: back to back, with gaps
                     and through a reset, and the directed R3 case, which must
                     decide on a flip path
======  ===========  ============================================================

Top-level tests
---------------

The table drops the ``top_`` prefix of the test names. A flush or reset test
whose name ends in the scenario runs an all-zero channel case.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Coverage
   * - r1_qpsk
     - Rank-1 QPSK end to end at constant latency
   * - r2_mods, r3_mods, r4_mods
     - Every modulation at ranks 2 to 4 and mixed modulations per layer, with
       random valid and ready. r4_mods adds 300-cycle output stalls, so the
       output buffer fills with 64 groups over several short jobs (R10). Random
       rank-3 and rank-4 cases (R3)
   * - mu_wanted
     - Multi-user, the wanted layer at every position
   * - sfbc
     - SFBC pairs of every modulation and the R5 pair, with latency checked (R5,
       R6, R11)
   * - sfbc_lone
     - SFBC job ending on an even RE, then a good SFBC job (R7)
   * - ant2
     - Two receive antennas in every mode
   * - groups
     - Groups of 1, 6 and odd sizes, with latency checked
   * - jobs
     - Ten back-to-back jobs of 12 REs in mixed modes at full rate (R2)
   * - keep
     - Rank-4 jobs whose second beats hold 6, 10, 12 and 14 LLRs
   * - deficient
     - Rank-deficient and all-zero channels (R4)
   * - saturated
     - Saturated samples with a tiny noise variance
   * - ties
     - Exact metric ties (R4)
   * - err_short, err_long, err_tlast, err_end, err_tag
     - RX TLAST early, RX beats past the RE count, lost RX TLAST, lost end flag
       and a wrong RX tag, each followed by a good job (R8)
   * - err_ch_short, err_ch_long, err_ch_start, err_ch_early
     - Channel packets of two and four beats, a lost channel start and an early
       end flag, each followed by a good job
   * - err_s1
     - Lost RX start while later jobs are committed (S1)
   * - err_s2
     - A 13-RE job in groups of 12, then a job whose first group is factored (S2)
   * - err_s3, err_s3_sfbc
     - RX start inside a job, in single-user and SFBC modes (S3)
   * - rate
     - Rank 4, groups of 6, both streams starting together, at full rate, with
       latency and channel-group latency (R1)
   * - zero_r1_qpsk, zero_r1_qpsk_lat, zero_r4_qam64, zero_qr, zero_sfbc_lat, zero_jobs, zero_jobs_rate, zero_rate
     - All-zero channels for framing and flow control: random valid and ready,
       latency, long stalls, QR rate with groups of 1, an SFBC job with gaps
       inside pairs (R6), mixed and full-rate job sequences
   * - zero_desc_error
     - Every commit check refused with SLVERR and repaired, then a good job
   * - flush_output, flush_output_rate
     - Flush with the output stalled inside a two-beat group (R9)
   * - flush_gap, flush_gap_r1_qpsk, flush_gap_sfbc
     - Flush with TVALID low in mid-job, in single-user and SFBC jobs (S4, and R7
       for the pair store)
   * - flush_channel, flush_channel_r1_qpsk, flush_channel_sfbc
     - Flush inside a channel packet (R9)
   * - reset, reset_r4_mods
     - Reset in mid-traffic and an access on every port in the first cycle after
       it
   * - gate_su, gate_mu_sfbc, gate_x2
     - Clock gating in every mode: single-user ranks 1 to 4 with each
       modulation on top and mixed modulations whose ordering picks the top,
       multi-user with each modulation wanted, SFBC of every modulation, and
       2x2 jobs of every mode
   * - gate_ltotal
     - L totals of 1, 8, 20 and 24, vectors with zero entries between non-zero
       ones for every modulation, and mixed modulations with a different L
       total each
   * - gate_share
     - Single-user ranks 2 to 4, multi-user and 2x2 at 64-QAM with L totals of
       8, 20 and 24, then rank 1 and SFBC, for the gated share
   * - gate_change
     - Eight back-to-back jobs at full rate whose L vectors, ranks and modes
       change with every job, so that the gates follow each slot's own context
       while older jobs are in flight
   * - gate_change_reset, gate_change_flush_output, gate_change_flush_gap, gate_change_flush_channel
     - The reset and flush scenarios on gate_change, with gates open in the first
       two

R12 is a choice of detection rule, measured by the floating-point BER runs of
``make ber``, and the timing half of R11 is checked by synthesis.

Cover points
------------

The cover points are ``cover property`` statements and covergroup bins at the
end of the testbenches. ``make coverage`` fails unless every one of them is hit, and unless
the RTL's lines and branches each reach 90%. The top-level points are in
``dv/top/tb_top_cover.sv``, which watches the ports and the scoreboard's view of
the job at the output.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Top-level point
     - Meaning
   * - su_rank1 ... su_rank4
     - An LLR beat of a single-user job of each rank
   * - mu_rank2 ... mu_rank4
     - An LLR beat of a multi-user job of each rank
   * - sfbc
     - An LLR beat of an SFBC job
   * - two_antennas
     - An LLR beat of a two-antenna job
   * - mod_qpsk ... mod_qam256
     - An LLR beat whose first layer sent has each modulation
   * - keep_first_N
     - A group's first beat with TKEEP of N bytes, N = 2, 4, ... 16
   * - keep_second_N
     - A group's second beat with TKEEP of N bytes, N = 2, 4, ... 16
   * - two_beat_group
     - Both beats of a group in consecutive cycles
   * - jobs_back_to_back
     - A job's TLAST beat followed at once by the next job
   * - llr_beat_held
     - An LLR beat held by TREADY low, then taken
   * - outbuf_full
     - 64 REs admitted and not yet out
   * - rx_waits, ch_waits
     - An input beat waiting for TREADY
   * - sfbc_pair_gap
     - An SFBC pair whose odd RE came later than the next slot
   * - flagged_group
     - A group with the error flag that is not the job's last
   * - fill_group
     - A group with the error flag and TLAST
   * - err_desc ... err_job_cut
     - Each ERR_STATUS bit but BUSY read back set
   * - aw_before_w, w_before_aw, aw_with_w
     - Write address before, after and with the write data
   * - write_slverr
     - A write answered with SLVERR
   * - shadow_pending_read
     - STATUS read with SHADOW_PENDING set
   * - irq_raised
     - ``o_irq`` rising
   * - flush_group_held
     - A flush written with a group's second beat held
   * - flush_output_idle
     - A flush written with TVALID low and a packet open
   * - flush_channel_cut
     - A flush written inside a channel packet
   * - flush_closing_beat
     - A closing beat with the flush flag and TLAST
   * - reset_in_traffic
     - Reset while LLR beats are still expected
   * - reset_first_cycle
     - Requests on every port in the first cycle after reset
   * - gate_cover: GROUP_open, GROUP_closed
     - An RE of each mode (single-user, multi-user, SFBC, 2x2) that opens at
       least one gate of the group, and one that leaves at least one gate of
       the group closed throughout, for each of the 14 gate groups. The LLR
       gates count by the RE's own window

======  ===================  ===================================================
Test    Point                Meaning
======  ===================  ===================================================
regs    aw_before_w,         Write address before, after and with the write
        w_before_aw,         data
        aw_with_w
regs    write_slverr,        A write and a read answered with SLVERR
        read_slverr
regs    busy_error_read      ERR_STATUS read back with BUSY set
regs    irq_raised           ``o_irq`` rising
regs    contexts_full        All eight job contexts in use
qr      rank1_taken ...      A group taken for a job of each rank
        rank4_taken
qr      two_antennas_taken   A group taken for a two-antenna job
qr      group_waits          A group presented and not taken
qr      all_records_in_use   Every factorization record written and not released
qr      store_read_refused   A store read refused during a store write
qr      flush_in_flight      A flush with groups taken and not released
chyp    rank2 ... rank4      An RE of each rank at the unit's input
chyp    qam256_on_top        An RE with 256-QAM at the top position
======  ===================  ===================================================

Not covered
-----------

* The gate cover points have no bin where the gating rule cannot reach it. No
  search gate opens for an SFBC RE, chyp_redetect_a opens only for flips of
  position 3 and so never in a 2x2 job, and the combining gates never open for
  a multi-user RE. A multi-user RE always searches, so top_search, chyp_obs,
  chyp_flip_shared and llr_search_scale are never closed for it.

* The BUSY error and a SLVERR read response are reached only in the register
  unit's test, since no top-level case writes a descriptor while the shadow is
  pending or reads an unmapped address.
* All eight contexts in use is a cover point of the register unit's test only,
  since the top-level testbench does not watch STATUS. No test loses the start
  beats of a job in every context, the state from which only a flush recovers.
* The synthesized netlist is not run in a top-level test.
* The RTL lines that no test reaches are marked with ``%`` in
  ``build/coverage/report/annotated`` after ``make coverage``. Most of them are
  in the channel aligner (``lcw_align_ch``), the LLR minimum search
  (``lcw_llr_min``) and the functions of ``lcw_chyp_pkg``.
