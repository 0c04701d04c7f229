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

R12 is a choice of detection rule, measured by the floating-point BER runs of
``make ber``, and the timing half of R11 is checked by synthesis.

Cover points
------------

The cover points are ``cover property`` statements at the end of the
testbenches. ``make coverage`` fails unless every one of them is hit, and unless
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

Formal proofs
-------------

``make formal`` runs SymbiYosys on three proof harnesses in ``dv/formal`` and
runs each harness again in the simulator on random stimulus, three seeds of
40,000 cycles for the packer and the aligner. A harness holds the unit, small
reference models and the environment as assumptions. Every property is a
clocked assertion of one expression, so the proof tool and the simulator check
the same text. A proof that fails, times out or ends undecided fails the target,
and so does a cover point that is not reached.

Sizes are reduced through the units' parameters where they have them and
otherwise through the environment. The packer and the aligner have no size
parameters, and their buffers and the eight job contexts are package constants,
so those proofs run the full-size units with a small environment.

.. list-table::
   :header-rows: 1
   :widths: 14 26 30 30

   * - Harness
     - Sizes and depth
     - What it shows
     - What it leaves out
   * - ``lcw_ctrl_formal``
     - Taps at 3 to 23 cycles, a four-cycle flush, three credits, the eight
       contexts. Unbounded (PDR)
     - Every admitted RE once at every tap, in order, at the tap's offset, and
       nothing from before a flush. Contexts, credits and the flush window
     - The real offsets and the 64 credits
   * - ``lcw_pack_formal``
     - At most four groups held, flushes of 8 cycles. Bounded: 24 cycles from
       reset, and 18 cycles for the TDATA checks (``data`` task)
     - Every group leaves once and in order, with its own tag, RE index, error
       flag, TKEEP and end-of-group, and TLAST on the last beat of a job's last
       group only. One tag per packet. After a flush, one closing beat with its
       fields while a packet is open, within 8 cycles, and no other new beat
       before it. No beat in reset or the cycle after. A presented beat holds
       until taken, through a flush. With no backpressure since reset, a
       group's last beat is on the bus 6 cycles after it enters. No credit returned that was not
       held, and after 8 quiet cycles every credit back and 64 entries free,
       with the credits reloaded from ``o_buf_free`` during a flush
     - Anything past the depth: at most about six groups and one flush. More
       than four groups held, a full output buffer and the pointers' wrap,
       which the simulation harness (with all 64 credits and output stalls of
       up to 300 cycles) and ``top_r4_mods`` reach
   * - ``lcw_align_formal``
     - Jobs of at most 4 REs in groups of at most 2, at most two jobs held,
       three record buffers, flushes of 8 cycles. Bounded: 18 cycles from reset
     - No transfer on either input in reset, the cycle after or a flush.
       Groups only for jobs held and no more than ``ceil(RE_COUNT /
       GROUP_SIZE)`` per job. REs in order, within the count, the last one
       marked, none after it. Every RE but a fill RE is paired with a loaded
       record of its own job and of group ``floor(i / GROUP_SIZE)``. A start
       beat with a queued job's tag is taken on the channel input within two
       cycles of a ready QR unit for every group the jobs held may still be
       owed, plus 16 (32 cycles in the proof). On the RX input it is taken
       within 12 cycles in which the oldest queued job's first record is
       loaded and a credit is there
     - Anything past the depth, which reaches the first REs after reset. The
       simulation harness, with all eight contexts held and jobs of up to 24
       REs in groups of up to 6, reaches the rest. The two start bounds are
       longer than the depth allows, so only the simulation can break them
       (each run prints its longest waits). Reuse of a context while the
       channel receiver still owes groups of its old job is assumed away,
       because a group names its job only by context

The bounded proofs still reach real faults: applied to a copy of the RTL,
mutant m02 fails the packer's ``a_group_keep`` at cycle 10, and mutants m03 and
m07 fail the aligner's ``a_pair_group`` and ``a_pair_loaded``.

Each harness follows every group, record or job by one free index that the
proof holds constant (``i_watch``), so the proof covers every position and the
reference models stay a few registers wide. In simulation the testbench moves
the index to the next group or record as soon as the watched one has left.

Mutant m04, in the channel receiver, has a miter of its own
(``dv/mutants/lcw_align_ch_miter.sv`` and ``m04.sby``, run by
``dv/mutants/equiv.sh m04``). It feeds the receiver and the mutant from one
source that keeps the AXI4-Stream rules and compares every output. The proof
does not close: PDR stops undecided at its 30-minute limit, and bounded model
checking does not get past 6 cycles in 15 minutes. eqy cannot take the input
rules, since it proves each partition on free inputs. The mutant stays open.

Not covered
-----------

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
