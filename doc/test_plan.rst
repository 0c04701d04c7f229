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
TREADY and optional long stalls or sparse refusals. The host model
(``dv/common/lcw_axil_host.sv``) is the one ``tb_regs`` uses, and queues
requests on each channel so that several can be in flight. A case folder in ``dv/tests/cases/top`` holds
the register actions (``regs.txt``), the RX and channel beats, the expected LLR
beats and the run settings (``meta.txt``, with valid and ready percentages,
stall length, the quiet length of sparse refusals, measurement requests and the
expected ERR_STATUS). The generator ``dv/model/gen_top_cases.py`` writes the
cases from the model. The testbench takes ``LAT`` from ``rtl/lcw_pkg.sv``, and
a case that states a latency must agree with it.

In sparse mode (``llr_sparse=Q``) the sink holds TREADY high except for bursts
of one to six single low cycles, half of them within two cycles of the one
before, each burst after a quiet run of ``Q`` to ``2Q`` cycles. This is the
stall pattern of the output schedule checks below. With ``llr_pattern=S`` the
sink draws a fixed pattern of the same shape from its own generator, seeded
with ``S`` and started at the first presented LLR beat, so that every case with
the same seed meets the same refusals whatever the block does.
A job's first beat on each input waits for the commit of its tag, as the
interface requires.

The monitors frame the RX stream by the job's antenna count. An RE of an
eight-antenna job is two beats, and its handshake, from which latency and the
slot grid count, is that of the second beat. The scoreboard follows the
interface's rules for an RE of the wrong length (a first beat with the half
flag or with TLAST, a second beat without the half flag) and ends the job
there, so the fill RE at that index has no handshake. It also follows the hold
register: when the start of a two- or four-antenna job is taken while the
first beat of an eight-antenna RE is due, that job's RE 0 is admitted later
without a handshake, and its last beat must leave ``LAT`` cycles after a slot
of the grid that begins at least two cycles after the start beat was taken.
Both monitors follow runs, late starts and silent drops as well. A run of
beats outside a job whose TLAST completes the oldest queued job's length ends
that job. Each monitor marks the tag of a job that the RX input passed without
its own start, and of a job started by a start that skipped jobs. A start of
the oldest queued job clears every mark. A start of no queued job whose tag is
marked is a late start, which clears the mark and is dropped. Reset clears the
marks and a flush keeps them. The beats behind
RX_LONG, RX_HALF, a late start or a flush that cut a job are dropped through
TLAST or up to a start.

A test is one case under one scenario.

=============  ==================================================================
Scenario       Sequence
=============  ==================================================================
plain          The case once, then the final register checks
reset          Reset after a quarter of the LLR beats with STATUS reads in
               flight, then requests on every port in the first cycle after
               reset, then the whole case again
flush_output   Output stalled with a beat after the first of a group on the bus
               (beat 1, or the beat that ``+lcw_flush_beat`` names), flush, then
               the whole case again
flush_gap      RX stopped halfway through the first job (on an odd count, so an
               SFBC job has an even RE waiting), the output drained, flush, then
               the whole case again
flush_channel  Channel stream stopped after the first beat of a packet, flush,
               then the whole case again
flush_edge     Output held, the FLUSH write taken ``+lcw_flush_edge`` cycles
               after the cycle in which the first LLR beat appears, then the
               whole case again
flush_half     RX stopped inside the first job, which must have eight
               antennas, after the first beat of an RE, the output drained,
               flush, then the rest of that job's beats (the second beat
               first), which must be dropped without an error, then the whole
               case again
reset_half     As reset, with the reset coming while the block holds the first
               beat of an eight-antenna RE. The rest of that job's beats go
               first after the reset, the second beat in the first cycle
flush_prior    Prior stream stopped inside a group of the first job after
               ``apr_cut`` beats, so that its RE waits, the output drained,
               flush, then the rest of that job's prior beats, which must be
               dropped without an error, then the whole case again
reset_prior    As reset, with the reset coming after ``apr_cut`` prior beats,
               inside a group. The rest of that job's prior beats go first
               after the reset, in the first cycle
hold_prior     Prior stream stalled at its first job, TREADY held low after 8
               groups until the RX input has stopped for 400 cycles, then the
               prior stream resumed until the prior input has stopped for 400
               cycles, then TREADY released and the case run to its end
flush_commit   The first job's commit and channel beats and ``flush_rx`` RX
               beats, the output drained, flush, then the later commits, and
               once they are copied the rest of both streams. After the flush
               only the later jobs' groups are expected
flush_at       The FLUSH write taken ``+lcw_flush_at`` cycles after the TLAST
               handshake of the first job's channel group 24
               (``+lcw_flush_group``), once in each of ``+lcw_flush_count``
               passes with the offset one cycle later each time, then the whole
               case again
=============  ==================================================================

The flush_output, flush_gap, flush_channel and flush_half scenarios read
ERR_STATUS before the FLUSH write and again once the beats that follow the flush
have been dropped, and the two reads must agree, because an input drops beats
silently after a flush. The flush_edge, flush_random and flush_commit scenarios
leave this out, since flush_edge times the write to the cycle, the first pass of
flush_random may still raise errors of its own and flush_commit clears nothing,
so its final ERR_STATUS is the case's own. The flush_at scenario takes only
cases without errors, and ERR_STATUS must read 0 after each of its flushes.

Every run checks the following.

* Every LLR beat matches ``expected.txt`` (TDATA under TKEEP, TKEEP, TUSER and
  TLAST), and no beat is missing or extra.
* Framing follows the descriptor of the job at the output: tag, RE index in
  order, TKEEP, end-of-group, TLAST on the last RE or with the error flag, and a
  closing beat after a flush only while a packet is open. No LLR exceeds the
  clip, and every LLR of a fill RE is -1. No LLR is zero unless its bit has a
  non-zero prior of its own in a job with priors (see Priors).
* TKEEP of each beat follows the group size: one beat up to 16 LLRs, two up
  to 32, three up to 40, and the last beat holds the rest.
* With the output not back-pressured, the last beat of every group leaves
  exactly ``LAT`` cycles after its RE's handshake (``LAT - 3`` after the odd RE
  for an SFBC pair with a gap), and the ``r`` beats of a group go in
  consecutive cycles, the first at ``LAT - r + 1``. An even SFBC RE whose odd
  RE is a fill RE has no stated latency, so only its order is checked.
* With or without backpressure, no group presents its first beat earlier than
  ``LAT - r + 1`` cycles after its RE's handshake.
* The output schedule. The scoreboard keeps the lag count of the interface
  from what it sees at the ports. A refused beat (TVALID high, TREADY low) adds
  1, and every slot of the admission grid subtracts its free beat cycles, not
  below 0: 3 without an RX admission and ``3 - r`` with an RE of ``r`` beats.
  A fill RE's slot has no handshake and subtracts 3 here, which only leaves
  this count below the block's. An RE of ``r`` beats admitted at least
  ``CATCH_UP_CYCLES`` (3) cycles after the last refused beat must find this
  count at ``3 - r`` or less, because the block's own count sees the same
  beats later and holds such an RE back above it. Such an RE must
  also leave exactly ``LAT`` cycles after its handshake, in consecutive beats,
  when no beat is refused from its handshake to that cycle. A flush stops
  these checks until the next pass, because the block clears its count in
  every flush cycle while a held beat may still be refused.
* RX admissions keep one phase of the three-cycle slot, and at most 64 REs are
  admitted and not yet out.
* Protocol assertions: presented beats and requests hold until taken, outputs
  are known, no port takes a transfer in reset, in the cycle after it or in any
  of the 8 flush cycles, the first included, and responses match requests. The
  channel input takes no beats in two cycles in a row, and the RX input none in
  three.
* Flush assertions on the packer and the controller: no output buffer write
  and no retired job from a flush cycle, a retired job after every last-group
  write outside a flush, and in every flush cycle the credits reload from the
  free entries and the credit returned in that cycle.
* Every register action gets the response ``regs.txt`` expects. At the end, ID
  reads back, ERR_STATUS matches ``meta.txt``, IRQ_STATUS.ERROR is set exactly
  when ERR_STATUS is not zero, ``o_irq`` is low until ERROR is enabled in
  IRQ_ENABLE and then follows it.
* A watchdog ends a run that exceeds its cycle budget.

Measurements are printed as ``MEASURE`` lines and checked where ``meta.txt``
asks for them: latency (``lat``, also checked against the limit of 160),
admission rate (at most 3.0 cycles per RE in steady state), channel-group
latency (at most 200 cycles), QR rate (a group every 18 cycles) and the output
schedule (``schedule``). When ``meta.txt`` names a job by ``rate_tag``, the
rate is taken over that job's REs alone, as the slots from its first handshake
to one slot past its last divided by its RE count, and checked against
``rate_limit``.

The schedule measurement counts the refused beats and the slots without an
admission from the first to the last admission of the job named by
``rate_tag`` (or of every RE), and prints the REs admitted and the slots lost
per refused beat with the job's group size in beats. It fails when the slots lost outnumber the
refused beats, so each refused beat costs at most one admission slot. It also
fails when no beat was refused or when no RE admitted after a refused beat was
held to ``LAT``, since the test then showed nothing.

Clock gating
~~~~~~~~~~~~

Every top-level run also checks the clock gates. A probe bound into each
``lcw_clock_gate`` samples its enable at the rising edge, and ``tb_top_gates``
holds the gate table of the design's clock gating section: every instance by
path, its group and the cycles after the RX handshake in which it may open. A
gate in the design that the table lacks, or a gate of the table that the design
lacks, fails the run, and so does an enable that is unknown out of reset.

The table is one row per group, or per part of a group where the
specification's per-RE table counts a lower stage, a flip block or a top lane
on its own. A row names the instances by a path pattern over units, lanes and
stages, gives the offset of its first stage and the offset that each pass or
phase adds, and says which fact of the RE opens the gate in each pass. For
example the row of ``chyp_redetect_b`` covers ten lanes of eight stages, opens
stage 1 in cycles 85, 86 and 93 and is opened in those passes by the sent bits
of positions 2, 1 and 2. A new gate group is one more row.

An open cycle of a gate belongs to the RE whose handshake lies one of the gate's
offsets earlier on the admission grid, because the offsets of a gate differ
modulo 3. The combining scaler's gates are the one exception, since their x2 and
x1 offsets lie three cycles apart. There the cycle goes to the RE whose context
opens the gate at that offset, and a cycle that both candidate REs expect fails
the run. When the RE's last offset has passed, the monitor compares the cycles
each gate opened with the cycles that the gating rule gives for the RE's
context, and a difference fails the run with the RE, the gate, and the seen and
expected counts, followed by the counts of the groups that differ.

The context comes from the reference model, not from the design: ``gates.txt``
in each case folder gives, for every RE the case sends, its mode, rank,
antennas, wanted layer, the modulation at each tree position after the group's
ordering, the candidate count of the top modulation, the L total of every
modulation and the RE's SFBC role. It also gives the open cycles of every part,
which ``dv/model/gating.py`` computes from the specification's table of open
cycles per RE, and the monitor's expected cycles, summed over the gates of each
part, must equal them. This checks the gate table itself. A part that the table
has and the file lacks, or the reverse, fails the run. The one allowance is
for the rotation unit's parts in cases written before eight antennas, which
count none. Their gates are still checked RE by RE against the rule, and the
run says that the model's sum was not there.
``dv/model/gen_gate_cases.py`` writes ``gates.txt`` by replaying the case's own
register, RX and channel files through the model, which must reproduce
``expected.txt`` first. A case folder without ``gates.txt`` fails every run on
it, so the command runs again with ``--counts-only`` whenever a top case is
added or written anew. The random generator writes ``gates.txt`` of each random
case the same way.

A fill RE has no handshake. It takes the next slot without one that has opened a
gate by the cycle of the first combining stage, which every fill RE reaches with
a search gate or that stage, because a fill RE is the last of its job and never
an SFBC even RE that is held. It has no group either, and the specification does
not say which modulation each of its tree positions carries, so the monitor
accepts the first order of the job's layer modulations that explains every gate
and prints it when it differs from the model's. The model's part counts are then
not compared, since they hold for the model's order. REs in flight at a flush
are checked only for opening no cycle outside the rule, and REs in flight at a
reset are not checked. Open cycles during reset and in the cycle after it are
ignored.

The rotation unit's antenna gates are rows of the same table. ``rot_ant_hi``
opens for every RE of an eight-antenna group (``E``) and ``rot_ant_mid`` for
every RE of a group of four or eight (``M``), fill REs included, in cycles 3 to
5 (``*_in_gate``), 4 to 6 (``*_prod_gate``) and 7 (``*_sum_gate``) after the
handshake. The monitor takes the antenna count from the RE's class in
``gates.txt``, so a gate that opens for an RE of another count fails the run.

The QR unit's row gates open per channel group, so they have a monitor of
their own beside the RE table. It counts from the cycle in which the QR unit
takes a group (``u_qr.i_grp_valid`` and ``u_qr.o_grp_ready`` outside a
flush) and holds the 20 gates of ``qr_row_hi`` and ``qr_row_mid`` with the open
cycles of the specification. Every open cycle must fall into the schedule of a
group taken in the 101 cycles before it. When the group's schedule has passed,
each of its gates must have opened exactly its cycles when the group uses the
row and never otherwise. The group's antenna count is read at the take from
the job context that the group names (``u_qr.i_grp.ctx``), so zero groups and
groups of jobs that input errors cut short are checked like any other. A group
in flight at a flush may open a subset of its cycles. An eight-antenna group opens
154 cycles in all, a four-antenna group 73 and a two-antenna group none.

The monitor prints the share of lane cycles gated per class of RE as
``MEASURE gate_lane_share`` lines. A class is the mode, the rank, and for a
searching RE the top modulation and its L total (for example
``su_r4_qam1024_l24``). The lane gates are those of ``top_lane``, ``lower_in``,
``lower_pos``, ``lower_wait``, ``chyp_flip_lane``, ``chyp_redetect_a`` and
``chyp_redetect_b``, which have 2,120 lane cycles per RE. ``make gate-share``
runs ``top_gate_share`` and tabulates these lines, and
``gen_gate_cases.py --share`` prints the shares that the rule gives for the
same case. The two must agree whenever the run passes, because every open cycle
is checked.

Test enable
~~~~~~~~~~~

``tb_top`` drives ``i_test_en`` low unless the run is given ``+lcw_test_en=1``,
which raises it at time zero, before the first reset edge, and holds it to the
end, through any reset of the scenario. With the input high, the gating monitor
also checks that the gated clock of every one of the 786 gates pulses in every
cycle, in reset and out of it. The probe sees the pulse on the gate's own
output, so a gate that ignores ``i_test_en`` fails the run on the first cycle.
The functional enables are still checked against ``gates.txt`` as above,
because the test enable must not change them.

The ``top_test_en`` tests build ``tb_top`` from ``dv/top/tb_top_twin.f``, which
defines ``LCW_TWIN`` and adds ``tb_top_twin``. That module holds a second
``lcw_top_mimo`` with ``i_test_en`` tied low on the same input wires and
compares its outputs with those of the block under test on every cycle from the
first clock edge: every ready, valid and ``o_irq`` always, and BRESP, the read
data and response and the LLR beat's TDATA, TKEEP, TUSER and TLAST while their
valid is high. The payloads are compared only then, because registers without a
reset start from different values in the two blocks under Verilator. A
difference fails the run with the cycle, the output and both values. The block
under test still drives the bus-functional models, so the scoreboard checks it
against the same ``expected.txt`` as the runs without the test enable.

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
                     commit check, shadow pending and BUSY with all twelve
                     contexts held, the held descriptor copied in the cycle
                     after a job's end, a commit meeting a job's end with twelve
                     contexts held, flush, the FLUSH write meeting a STATUS read
                     and a job's end, reset under traffic, the slot line and
                     credits, the lag count with jobs of one, two and three
                     beats, ANT8, the ANT2 and ANT8 refusal, RX_HALF, random
                     traffic, and the software register header
qr      tb_qr        ``lcw_qr`` against the model's records of ``qr.txt`` and
                     ``qr8.txt``, two-, four- and eight-antenna groups mixed in
                     both directions with the test enable toggled at random:
                     records bit-exact, R diagonal, shift and reconstruction
                     bound, QR latency and rate, a full store, flush and reset
                     in mid-traffic. The groups take the twelve contexts in
                     turn. It fails unless every context is taken and the
                     cases hold groups whose largest column shift is 1 or 2
                     and groups where it is 3
chyp    tb_chyp      ``lcw_chyp`` against the model's REs: back to back, with gaps
                     and through a reset, and the directed R3 case, which must
                     decide on a flip path
======  ===========  ============================================================

``tb_regs`` also checks the software header ``sw/lcw_regs.h``. The C file
``dv/unit/regs/tb_regs_header.c`` includes the header and returns its values by
macro name through DPI-C, so the header is compiled with the bench in both
simulators. Every address, field position and width, ID and VERSION value, the
context count and every descriptor reset value is compared with the bench's own
constants from the register map, and a difference prints ``TEST FAILED`` with the register and
field. Each register is also accessed at least once at the header's address
(the reset reads, a write and read-back of every writable register, and the
directed CTRL, STATUS, IRQ_STATUS, ERR_STATUS, ERR_JOB, DONE_JOB and COMMIT
accesses), so a wrong address also shows as a wrong access.

Top-level tests
---------------

The tables drop the ``top_`` prefix of the test names. In the first table, a
flush or reset test whose name ends in the scenario runs an all-zero channel
case.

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
       output buffer holds up to 46 groups over several short jobs. Random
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
   * - groups_one
     - A 120-RE job in one group, so that the QR unit fills the store, then a
       12-RE job in groups of 1, bit-exact with latency checked. Every record
       of the second job is in the store and the QR unit writes none while it
       runs, so it must be admitted at 3.0 cycles per RE (U1)
   * - groups_split
     - The same long first job, then a 13-RE job in groups of 2, whose last
       group has one RE, and a 12-RE job in groups of 2. Every record is in
       the store, and the REs of the last two jobs together must be admitted
       at 3.0 cycles per RE, so the single group of one RE costs no slot
   * - jobs
     - Ten back-to-back jobs of 12 REs in mixed modes at full rate (R2)
   * - jobs_random
     - The jobs case with input TVALID and output TREADY at 70% per cycle
       (``+lcw_valid=70 +lcw_ready=70``), without its latency and rate figures
   * - jobs_stall
     - Thirty-six back-to-back jobs of 12 REs in mixed modes (1024-QAM, two
       and eight antennas among them) under 300-cycle output stalls. The
       second stall comes while later jobs still wait for a context, so
       contexts take new jobs while groups of their old ones wait in the
       output buffer, and each of those groups must keep its own tag (R10,
       cover point context_reused_buffered). r4_mods and zero_jobs hold only
       eight jobs, fewer than there are contexts
   * - keep
     - Rank-4 jobs whose second beats hold 6, 10, 12 and 14 LLRs
   * - deficient
     - Rank-deficient and all-zero channels (R4)
   * - saturated
     - Saturated samples with a tiny noise variance
   * - ties
     - Exact metric ties (R4)
   * - err_short, err_long, err_tlast, err_end, err_tag, err_stray
     - RX TLAST early, RX beats past the RE count, lost RX TLAST, lost end flag,
       a wrong RX tag and two RX beats without a start between two jobs, each
       followed by a good job (R8)
   * - err_long_start, err_tag_ended
     - An RX start that carries the tag of a job that has already started and
       names no queued job: the second of two RX beats past a job's count,
       and a start with the tag of a job that ended at its count, ahead of the
       next job's start. Each is dropped with RX_START and the next job runs
       bit-exact
   * - err_short_ch_short
     - RX TLAST on RE 1 of 40 in groups of 1 and a two-beat channel packet for
       group 30, which arrives after the RX stream ended and is discarded but
       still raises CH_SHORT, then a good job. The minimal case of random seed
       2042
   * - err_short_ch_end, err_short_ch_cut
     - The same short job with a four-beat packet for group 25 and no end flag
       on the last group, and with the channel stream cut after group 30 so
       that the next job's start ends the job. Every packet named comes after
       the RX stream ended, and each still raises its error
   * - err_ch_short, err_ch_long, err_ch_start, err_ch_early
     - Channel packets of two and four beats, a lost channel start and an early
       end flag, each followed by a good job
   * - err_ch_early_stray
     - An early end flag, then a packet without a start flag while the next job
       is queued, which must raise CH_START. A long first job makes sure the
       last job is committed by then
   * - err_ch_cut_stray
     - A channel packet cut after one beat by the next job's start, that job's
       end flag on the first of its four groups, then a packet without a start
       flag. The cut is the only start since reset, so CH_START must be raised,
       besides CH_SHORT and CH_END_EARLY
   * - err_ch_early_stray_first, err_ch_early_stray_alone
     - The first job after reset ends its channel groups early, then a packet
       without a start flag follows. The job's start has ended silent
       dropping, so CH_START must be raised while the next job is queued, and
       not raised when no job is queued
   * - err_s1
     - Lost RX start while later jobs are committed (S1)
   * - err_s2
     - A 13-RE job in groups of 12, then a job whose first group is factored (S2)
   * - err_s3, err_s3_sfbc, err_s3_sfbc_odd
     - RX start inside a job, in single-user and SFBC modes (S3). In
       err_s3_sfbc_odd the fill RE falls at an odd position and completes the
       pair
   * - run_late_start
     - An RX start with the tag of no queued job and as many beats as the
       oldest job's eight REs, TLAST on the last. The run ends that job with
       one fill RE and RX_START, its own start is late, and its beats are
       dropped silently through TLAST before a good job
   * - silent_long, silent_end_missing
     - Behind RX_LONG, 12 extra beats with TLAST on the last, and behind
       CH_END_MISSING, two packets without a start, the end flag on the
       second. Each is as long as the next job, and both are dropped silently
       through the end mark, so that the next job runs bit-exact instead of
       being ended by a run. In silent_end_missing a last job whose channel
       start is lost follows, and its packets are a run that gives it zero
       groups, flagged, with CH_START
   * - run_past_length, run_past_length_own
     - Behind a good job, a job's eight RX beats without a start and without
       TLAST, then 14 more beats and TLAST. The run is longer than the job and
       is dropped with RX_START, so the job waits until the next job's start
       skips it with its fill RE. In run_past_length_own the job's own beats
       follow the run, and the job must run bit-exact
   * - run_short_rest
     - A spurious RX TLAST on RE 3 of a 12-RE job, with the eight REs after it
       still sent. They are a run whose TLAST completes the next job's eight
       REs, so that job ends with its fill RE, its own start is late and is
       dropped, and a good job follows
   * - run_after_long
     - Three RX beats past a job's count, TLAST on the third, then the last
       job's beats without a start. The run begins after that TLAST and ends
       the job with its fill RE instead of leaving it to wait for a start
   * - flush_cut_commit
     - The flush_commit scenario with the RX stream cut after 8 of a job's 24
       REs. The 16 beats left, more than the next job's 12 REs, meet that job
       queued and must be dropped silently, and ERR_STATUS stays 0
   * - flush_lost_start
     - The flush_commit scenario with the flush between two jobs, the second
       of which loses its RX start. A flush that cuts no job leaves no silent
       drop, so that job's beats are a run that ends it with its fill RE and
       RX_START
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
   * - flush_edge_before, flush_edge_write, flush_edge_first, flush_edge_second
     - The first LLR beat of an SFBC job appears a cycle before the FLUSH write's
       cycle, in it or in the flush's first cycle, and stays and leaves after the
       flush, or is due in the flush's second cycle and is dropped
   * - flush_edge_write_r1_qpsk, flush_edge_write_r4
     - The same in the write's cycle for a rank-1 group and for the first beat
       of a two-beat group
   * - reset, reset_r4_mods
     - Reset in mid-traffic and an access on every port in the first cycle after
       it
   * - random_2 ... random_94
     - Ten constrained-random cases of about 2,500 REs each, below
   * - gate_su, gate_mu_sfbc, gate_x2
     - Clock gating in every mode: single-user ranks 1 to 4 with each
       modulation on top and mixed modulations whose ordering picks the top,
       multi-user with each modulation wanted, 1024-QAM wanted on every layer
       of ranks 2 to 4 and interfering at every lower position, SFBC of every
       modulation, and 2x2 jobs of every mode with 1024-QAM at both positions
       and on either wanted layer
   * - gate_ltotal
     - L totals of 1, 8, 20 and 24 with 64-QAM and with 1024-QAM on top,
       vectors with zero entries between non-zero ones for every modulation
       (the 1024-QAM one up to parent rank 31), and mixed modulations with a
       different L total each
   * - gate_share
     - Single-user ranks 2 to 4, multi-user and 2x2 with 64-QAM and with
       1024-QAM on every layer at L totals of 8, 20 and 24, then rank 1 and
       SFBC, for the gated share
   * - gate_change
     - Eight back-to-back jobs at full rate whose L vectors, ranks and modes
       change with every job, so that the gates follow each slot's own context
       while older jobs are in flight. One job is multi-user with 1024-QAM
       wanted and one a rank-4 job of three-beat groups
   * - gate_change_reset, gate_change_flush_output, gate_change_flush_gap, gate_change_flush_channel
     - The reset and flush scenarios on gate_change, with gates open in the first
       two
   * - test_en_jobs, test_en_jobs_random, test_en_sfbc, test_en_r4_mods
     - The jobs case (every mode, ranks 1 to 4 and 2x2) at full rate with its
       latency and rate figures and at 70% valid and ready, SFBC pairs, and
       rank 4 with mixed modulations and output stalls, all with
       ``+lcw_test_en=1`` beside the twin block
   * - test_en_reset, test_en_flush_output
     - The reset and output flush scenarios on gate_change with the test
       enable held high throughout

The 1024-QAM tests below carry 1024-QAM on at least one layer of most jobs.
At the Es/N0 of 30 to 42 dB that 1024-QAM needs, the most significant bits'
LLRs are far above the clip, so these jobs use an LLR scale of 0x20 unless the
row says otherwise, which keeps about two thirds of the LLRs below the clip.
The ``meta.txt`` of each case lists, per job, how many REs carry 1024-QAM at
each tree position after the group's ordering. Column gains that double from
one layer to the next put a single 1024-QAM layer at a chosen position in the
single-user cases.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Coverage
   * - q1024_su_r1
     - Rank 1 at LLR scales 1.0, 1.5 and 0.125, a clip of 40, and groups of 2,
       with latency checked
   * - q1024_su_r2, q1024_su_r3
     - Ranks 2 and 3 with 1024-QAM on every layer, and one 1024-QAM layer
       beside 256-QAM, 64-QAM or QPSK at each tree position. su_r2 runs with
       random valid and ready, su_r3 with latency checked
   * - q1024_su_r4
     - Rank 4 with 32, 34, 36, 38 and 40 LLRs per RE (third beats of 2 to 8
       bytes), one 1024-QAM layer at each tree position, and 300-cycle output
       stalls that fill the output buffer with three-beat groups
   * - q1024_mu_w0 ... q1024_mu_w3
     - Multi-user with the wanted 1024-QAM layer at layer 0 to 3, at every
       rank that allows it, beside other modulations and beside 1024-QAM
       interferers. w0 and w2 check latency, w1 and w3 run with random valid
       and ready
   * - q1024_sfbc
     - SFBC 1024-QAM pairs in groups of 2 and 6 and with a clip of 20, with
       latency checked
   * - q1024_sfbc_lone
     - An SFBC 1024-QAM job ending on an even RE, then a good one
   * - q1024_x2
     - Two receive antennas with 1024-QAM in single-user rank 1 and 2,
       multi-user with either layer wanted, and SFBC
   * - q1024_mix_qpsk, q1024_mix_qpsk_mu
     - 1024-QAM beside QPSK in one group, single-user and multi-user with the
       1024-QAM layer wanted, with latency checked. mix_qpsk_mu holds the
       noiseless orthogonal case of D2, with the corner symbol 31+31j on every
       other RE
   * - q1024_mix_all
     - A different modulation on every layer, single-user and multi-user, with
       random valid and ready
   * - q1024_after_256, q1024_before_256
     - A 1024-QAM job admitted in the slot after a 256-QAM job, and the
       reverse, in single-user, multi-user and SFBC modes. Latency is checked,
       and the admission rate must stay at 3.0 cycles per RE across the job
       changes
   * - q1024_err_rx, q1024_err_ch
     - Early RX TLAST, a start inside a rank-4 1024-QAM job (a fill RE of 40
       LLRs, all -1) and RX beats past the count, then short and long channel
       packets and an early end flag, each case followed by a good job
   * - q1024_rate
     - Rank 4 with 1024-QAM on every layer and the default L vector (24
       extensions), groups of 6, TREADY high: exactly 3.000 cycles per RE over
       240 REs, three beats in every three cycles, latency and channel-group
       latency (R1)
   * - q1024_jobs
     - Sixteen back-to-back 1024-QAM jobs of 12 REs in every mode at full rate
       and latency checked, so that four of the twelve contexts are reused (D4)
   * - q1024_jobs_random
     - The q1024_jobs case at 70% valid and ready
   * - q1024_stall
     - A 720-RE rank-4 1024-QAM job in three-beat groups with sparse refusals
       (``llr_sparse=300``) and the output schedule measured: each refused beat
       costs at most one slot, and every RE admitted 3 cycles or more after the
       last refused beat leaves at LAT unless a beat is refused before it does
       (D1)
   * - q1024_saturated, q1024_zero, q1024_deficient, q1024_ties
     - Saturated samples with a tiny noise variance (latency checked), all-zero
       channels with 500-cycle stalls (the model's LLRs must all be -1),
       rank-deficient channels and exact metric ties, each with 1024-QAM in
       every mode
   * - q1024_desc_error
     - VERSION, the reset value of DESC_L_QAM1024 read back, modulation codes
       5 to 7 refused on a used and an unused layer, the fifth L vector refused
       for a sum of 25, a zero entry 0 and a large entry 31, a 1024-QAM layer
       read back through MOD and MODX, then a job with a vector of 24 spread
       over entries 0 to 27, on all-zero channels
   * - q1024_flush, q1024_flush_last
     - Flush in the middle of a rank-4 1024-QAM job with the output stalled on
       the second or on the third beat of a three-beat group. The held beat
       leaves, the rest of the group is never sent and a closing beat follows
   * - q1024_flush_gap, q1024_flush_edge
     - The flush_gap scenario on the same job, and the flush_edge scenario
       with the FLUSH write taken in the cycle in which the first beat of a
       three-beat group appears
   * - q1024_reset
     - The reset scenario on q1024_su_r4
   * - q1024_test_en, q1024_test_en_su_r4
     - q1024_jobs and q1024_su_r4 with ``+lcw_test_en=1`` beside the twin block

Eight receive antennas have the tests below. The a8 cases come from the model,
the zero_a8 and zero_lag cases from ``dv/top/zero_cases.py``.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Coverage
   * - a8_su, a8_mu, a8_sfbc, a8_r1, a8_q1024
     - Every mode at eight antennas: single-user ranks 2 to 4 with every
       modulation and mixes with 1024-QAM (random valid and ready, 300-cycle
       stalls), multi-user with the wanted layer at every position, SFBC pairs
       and rank-1 combining with latency checked, and 1024-QAM jobs of two,
       four and eight antennas back to back
   * - a8_deficient, a8_zero, a8_ties, a8_saturated, a8_fullscale
     - Rank-deficient and all-zero channels, exact ties, saturated samples
       with a tiny noise variance, and every channel part at the largest
       scaled value so that R saturates, all at eight antennas
   * - a8_rate, zero_a8_rate
     - Rank 4, groups of 6, TREADY high at eight antennas: exactly 3.000 cycles
       per RE, latency and channel-group latency
   * - qr_x2, qr_x4, qr_x8
     - One 48-RE job in groups of one RE at two, four and eight antennas, so
       that the QR unit sets the pace and every RE waits for its own group.
       The channel port must take a group every 18 cycles in steady state and
       every RE must leave at ``LAT``. The channel-group latency is that of the
       first group, the only one that no earlier RE's admission hides, and
       must be at most 200 cycles
   * - flush_at_x2, flush_at_x8
     - The qr_x2 and qr_x8 jobs under flush_at with offsets 1 to 20. The
       channel port takes a group every 18 cycles there, so the flush's first
       cycle meets every cycle of the QR unit's period, the cycle in which it
       takes a group included. Each pass checks its LLR beats up to the flush
       bit-exact and at ``LAT``, and the channel groups from the seventh to
       the 24th at one every 18 cycles or faster. The last pass runs the whole job
   * - a8_jobs, a8_jobs_random
     - Twelve back-to-back eight-antenna jobs of 12 REs in every mode, held to
       3.000 cycles per RE with latency checked (D6), and the same case at 70%
       valid and ready. Each job has a context of its own, so a8_jobs72 below
       is the run that reuses them
   * - a8_jobs13
     - The same twelve jobs with 13 REs each (14 for the SFBC job), one group
       each, at 3.000 cycles per RE with latency checked
   * - zero_a8_jobs_rate
     - Eight back-to-back eight-antenna jobs of 12 REs on all-zero channels at
       3.000 cycles per RE. With eight jobs each has a context of its own, so
       this run does not reach the context limit of D6
   * - a8_changes, a8_changes_random, zero_a8_changes
     - Jobs of eight, four and two antennas in turn, each admitted in the slot
       after the last with the previous job in flight, at full rate with
       latency and rate checked, at 70% valid and ready, and on all-zero
       channels with stalls (D5)
   * - test_en_a8_changes, test_en_a8_changes_random, test_en_a8_jobs,
       test_en_a8_reset_half
     - The same with ``+lcw_test_en=1`` beside the twin block, which runs with
       the test enable low: both blocks are checked against the model and
       against each other cycle by cycle, so a gated row that kept an earlier
       group's values shows with either setting (D5)
   * - a8_half_missing, a8_half_extra and their ``_start_alone``,
       ``_middle_alone`` and ``_end_alone`` forms
     - One half of an RE lost or repeated at the start, in the middle and at the
       end of an eight-antenna job, with the next job queued and with none
       behind it: RX_HALF, a fill RE at that index, the rest of the job dropped
       silently, and the next job bit-exact (D7)
   * - a8_err_rx, a8_err_ch
     - Early TLAST, a start where a first or a second beat is due, beats past
       the count, and channel packets of the wrong length for the antenna count
       (five beats at four antennas, three at eight, short and long five-beat
       packets), each followed by a good job
   * - a8_err_long_start
     - Three REs past the count at eight antennas, the third opened by a
       start with the ended job's own tag, then a good job
   * - a8_flush_half, zero_a8_flush_half
     - The flush_half scenario: a flush with the first beat of an RE held, the
       second beat and the rest of the job dropped after it, then the case
       bit-exact
   * - a8_reset_half, zero_a8_reset_half
     - The reset_half scenario: a reset with the first beat of an RE held and
       the second beat presented in the first cycle after it, with a request on
       every other port in that cycle too, then the case bit-exact
   * - a8_reset, a8_flush_output, a8_flush_channel
     - The reset scenario on a8_changes, and the flush_output and
       flush_channel scenarios at eight antennas
   * - lag_b1, lag_b2, lag_b3
     - The output lag count: one 600-RE job of one-, two- and three-beat
       groups each under the same fixed pattern of refused beats
       (``llr_pattern=7``). Each prints the REs admitted and the slots lost per
       refused beat, and keeps the D1 checks: each refused beat costs at most
       one slot, and every RE admitted 3 cycles or more after the last refused
       beat leaves at ``LAT`` unless a beat is refused before it does
   * - lag_fill
     - A 12-RE job of three-beat 1024-QAM groups, then a 600-RE rank-1 QPSK
       job, both at full rate, with ``i_llr_tready`` high in one cycle of three
       (``llr_every=3``). The refused beats keep pace with the free cycles of
       the one-beat slots, so the lag count stays low, the output falls behind
       and all 64 output credits are taken (cover point outstanding_credits).
       Every beat is checked bit-exact with its tags (design review C1)

The block holds twelve job contexts. A job holds one from its copy until its
last group is written to the output buffer. The register actions of a case run
ahead of the streams, so a case of back-to-back jobs fills all twelve at its
start, and from the thirteenth job on each copy waits for a job to be done. The
tests below reuse every context at full rate at each antenna count, hold a
commit while all twelve are in use, and keep a job queued on the channel input
while twelve others hold the contexts. The aligner's job ring has 16 entries,
indexed by the low four bits of a six-bit job sequence number, so a case of
more than 16 jobs takes the ring around while the contexts wrap at 12, and one
of more than 64 wraps the sequence number.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Coverage
   * - jobs_x2, jobs_x2_random
     - Twenty-four back-to-back two-antenna jobs of 12 REs in groups of 6, in
       every 2x2 mode (single-user ranks 1 and 2, multi-user with either layer
       wanted, SFBC) with mixed modulations and 1024-QAM, at 3.000 cycles per
       RE in steady state with latency checked (D6), and the same case at 70%
       valid and ready
   * - jobs_x4, jobs_x4_random
     - The same at four antennas, over single-user ranks 1 to 4, multi-user
       ranks 2 to 4 and SFBC. jobs and q1024_jobs hold ten and sixteen jobs,
       and only q1024_jobs reuses contexts, with 1024-QAM in every job
   * - a8_jobs72, a8_jobs72_random, test_en_a8_jobs72
     - Seventy-two back-to-back eight-antenna jobs of 12 REs in groups of 6,
       twelve modes whose modulations move on by one code in each of six
       rounds, so that each context takes six jobs while the jobs before it
       are in flight. The steady state from RE 216 on must be 3.000 cycles per
       RE with latency checked (D6). On the 1.2 design, with eight contexts,
       the same case runs at 3.028. The ring and the sequence number both
       wrap (D8). Then the case at 70% valid and ready, and beside the twin
       block with ``+lcw_test_en=1``
   * - contexts_full
     - Twelve jobs committed with their first RX and channel beats held until
       a thirteenth commit is accepted. That commit must leave SHADOW_PENDING
       set with STATUS[7:4] reading 12 and JOB_DONE and SHADOW_FREE clear. A
       DESC_LLR write and a COMMIT must then get SLVERR, ERR_STATUS must read
       BUSY alone and ERR_JOB the held job's tag. Once SHADOW_PENDING clears,
       DONE_JOB must count exactly one job with the first job's tag,
       IRQ_STATUS must show JOB_DONE and SHADOW_FREE, and STATUS twelve
       contexts again. The thirteenth job then runs bit-exact with the
       descriptor of its accepted commit, and DONE_JOB counts 13 jobs at the
       end. The second job has 36 REs, so that it cannot be done before those
       reads
   * - jobs_ring
     - A 120-RE job in groups of 1 whose RX stream ends with TLAST on RE 1,
       with eleven 12-RE jobs committed behind it. Its context is retired
       while the channel input still frames and discards the rest of its 120
       groups, so the thirteenth job is copied into that context while the
       first is still queued on the channel input, and 13 jobs are queued at
       once (D8). Seven more jobs follow, so that the ring wraps at 16 while
       the contexts wrap at 12. RX_SHORT, and every later job bit-exact
   * - jobs_skip12
     - Twelve jobs committed, the first eleven sent without their start
       flags on either input, so that the twelfth job's start skips all
       eleven while every context is held and a thirteenth commit waits in
       the shadow. The thirteenth job takes the second job's tag while that
       job is still queued. Two of the skipped jobs have eight antennas, so
       the block takes the twelfth start into the hold register once the first
       of them is the oldest job and admits its RE 0 from there. Each skipped
       job ends with one flagged fill RE, RX_START and CH_START are set, and
       the last two jobs run bit-exact (design review D9)
   * - jobs_skip12_x4
     - The jobs_skip12 case with two- and four-antenna jobs only, so the
       twelfth start stays on the port until its job is the oldest
   * - jobs_cut_hold
     - Three rounds in which a start cuts the job in progress and names a job
       queued behind an eight-antenna job that sends no RX beats. The block
       must take the start into the hold register once the eight-antenna job
       is the oldest and admit RE 0 from there, with its last beat ``LAT``
       after its slot. The cut job has four antennas in the first round. In
       the second it has four as well, and a four-antenna job is skipped
       ahead of the eight-antenna one. In the third it has eight, and the
       start comes in place of a second beat. RX_START and JOB_CUT are set,
       and every group is bit-exact with its fill REs (design review D9)

The accuracy cases below aim at the column shift of the QR, the bound on the
rotated vector, the symmetric saturation of distances and the LLR shift. Their
channels and received vectors are built to order rather than drawn, and the
``meta.txt`` of each case lists what it reaches in the model: the gap
``g - g_l`` of every active column, the step-0 ties, the parts that the bound
cuts at positions with and without off-diagonal terms, the REs cut in some
parts only, rank-1 distances at and beyond ``2^20``, metrics at ``MET_MAX``
and the range of ``T`` per job. While it writes a case, the generator also
checks the model's group shift, step-0 order and rotated vector against its
own reading of those rules, and stops on a difference.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Coverage
   * - acc_shift_x2, acc_shift_x4, acc_shift_x8
     - Columns whose largest scaled parts lie 0 to 8 binary orders apart, so
       that the column shift takes every value from 0 to 3 and is capped, some
       at the smallest or largest part of an msb. Single-user ranks 2 to 4
       with partial and full expansion at each antenna count, and at two
       antennas also a 1024-QAM wanted layer beside a QPSK interferer and SFBC
   * - acc_shift_mu
     - A 1024-QAM wanted layer among three QPSK interferers, wanted on each
       layer at four and eight antennas: channel parts of one size, where the
       QPSK columns set ``g`` and the wanted column's shift is capped, and the
       wanted column 0 to 5 orders below the strongest interferer
   * - acc_shift_sfbc
     - SFBC with either column up to 5 orders weaker, at two, four and eight
       antennas
   * - acc_shift_zero
     - An all-zero column beside strong ones in single-user, multi-user and
       SFBC jobs (its shift is 0), a column of parts -1, 0 and 1 beside a
       strong one (``g_l`` at its floor of 1, the shift capped at 7), and weak
       groups with ``g`` of 1 and 2
   * - acc_order_ties
     - Two columns with different shifts whose own norms differ while their
       norms in the common scale (``n >> 2d``) tie, so that the lowest layer
       must be picked, and pairs one apart. In most groups the lower layer has
       the larger own norm, so an order on the own norms picks the other one.
       Partial and full expansion and multi-user, at two, four and eight
       antennas
   * - acc_bound_x2, acc_bound_x4, acc_bound_x8
     - Received vectors far outside the constellation in every mode (rank-1
       combining, ranks 2 to 4 where the antennas allow, multi-user, SFBC) at
       each antenna count: every sample at full scale with random signs, one
       antenna so, eight times the vector, and eight times a vector of corner
       symbols. One group in three has a tiny noise variance, the others a
       noise weight that keeps most LLRs below the clip
   * - acc_bound_partial
     - Received vectors scaled by 1.0 to 2.5, one antenna at full scale, and
       noise tails at 4 dB, so that the bound cuts some parts of an RE and
       not others
   * - acc_dist_limit
     - Rank-1 1024-QAM REs on real channels at four and eight antennas whose
       received vectors are solved so that a distance of the metrics is
       exactly ``2^20 - 1``, ``2^20`` or ``2^20 + 1``, on either side. Then
       large R with far observations in SFBC, single-user ranks 2 and 4 and
       multi-user, with column pairs alike so that the lower position of each
       pair cancels far symbols of the top's list. This put PED sums at
       ``MET_MAX`` with the 1.2 metric, and no longer does with the 28-bit
       metric and the group's PED shift
   * - acc_llr_shift
     - ``T`` from -17 (``NVI_E`` 0 at ``g = 18``) up to 56 (``NVI_E`` 63 at
       ``g = 1``), with an LLR scale of 0xFFFF at the
       large end, in rank-1, rank-4, SFBC and multi-user jobs. The PED shift
       ``s`` takes up most of the range that ``NVI_E`` and ``g`` span, so
       ``T`` reaches less far than in release 1.2

The 1.0 tests keep their cases, whose expected files the model writes again
for the arithmetic of release 1.2, so every 1.0 mode's latency is measured again against the
package's ``LAT``.

Priors
------

A case with jobs that take priors also holds ``apr.txt``, the beats of the
prior stream in the format of ``rx.txt``. A third source drives
``s_axis_apr`` with TVALID at ``apr_valid`` percent (100 unless ``meta.txt``
says otherwise, so that a beat is presented in every cycle). Like the other
sources it holds a job's start beat until that job's commit, and only jobs with
the APR bit count here. With ``apr_pause_at`` and ``apr_pause`` it presents
nothing new for that many cycles once that many beats were taken. A case
without ``apr.txt`` keeps TVALID low on this port, so every older case runs as
before.

The generator draws the prior bytes after it has framed the RX and channel
streams, because some kinds follow the job's own LLRs without priors:

======================  ======================================================
Kind                    Prior bytes
======================  ======================================================
random                  Any byte, -128 included
weak                    -6 to 6
second                  The job's own LLRs without priors, as a decoder's output
                        would come back in a second pass
agree, disagree         127 or -128 with the sign of those LLRs, or against it
mixed                   agree or disagree per bit
strong                  127 or -128 of random sign
zero                    All zero
======================  ======================================================

Bytes past a group's last LLR carry random data, which the block must ignore.
In a job with priors each line of ``expected.txt`` has a fifth field, which
marks in the format of TKEEP the LLRs whose bit has a non-zero prior of its
own after the model's framing of the prior stream. Only these LLRs may be 0,
since an extrinsic value is 0 when the channel says nothing about its bit. A
group that the framing replaced by zero priors, and a fill RE, mark none. For
example an RE of a rank-1 16-QAM job with priors ``+40, 0, -7, 0`` marks bytes
0 and 2 (``0005``).
The model of the prior stream's framing (``dv/model/framing.py``) keeps its own
queue of the jobs with priors and applies the framing table to it. It replaces
the groups that a short, cut or skipped job never sends by zero priors and
flags them, and the flag is ORed into the RE's error flag on the output. A fill
RE takes zero priors. The prior stream is framed without regard to the RX
stream, so the prior beats of a job that the RX stream ended early are framed,
checked and dropped like any others. The generator checks the model on three
points as it writes the cases: a job with all-zero priors must send exactly the
LLRs of the same job without priors, and on an all-zero channel every bit with
a prior must give 0 (the extrinsic of the exact max-log MAP) and every other
bit -1 or 1.

The protocol checks cover the fifth port: a presented prior beat holds until
taken, and ``o_apr_tready`` takes no beat in reset, in the cycle after it or in
a flush. The twin compares ``o_apr_tready`` too. ``tb_reset_x`` presents a
prior beat without a start in the first cycle after reset, which the block
must take and drop without an error, and checks that ``o_apr_tready`` is known
and low in reset.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Coverage
   * - apr_su
     - Single-user rank 1 to 4 with priors, every modulation and mixes per layer
   * - apr_mu
     - Multi-user with priors, the wanted layer at every position
   * - apr_sfbc
     - SFBC with priors for every modulation, and a job ending on an even RE
   * - apr_x2, apr_a8, apr_q1024
     - Every mode with priors at two and eight antennas, and 1024-QAM with
       three-beat prior groups, alone and beside other modulations
   * - apr_order
     - Single-user and multi-user jobs whose column gains sort the layers in
       an order other than the output order, among them QPSK on layer 0 and
       16-QAM on layers 1 to 3 with layer 2 on top (P4)
   * - apr_second_pass
     - Five jobs, each followed by the same job with its first-pass LLRs as
       priors
   * - apr_zero
     - Five jobs, each followed by the same job with zero priors, which must
       send the same LLRs
   * - apr_saturated
     - Saturated priors that agree with the channel, disagree with it, and do
       both per bit, in four modes
   * - apr_nvi
     - Zero and tiny noise weights, and the zero groups of CH_END_EARLY and
       CH_SHORT, under strong priors (P1)
   * - apr_zero_channel
     - All-zero channels with strong priors in every mode (P2)
   * - apr_jobs, apr_jobs_random
     - Jobs of 12 REs with and without priors alternating back to back, with
       latency and rate measured, and under random valid and ready
   * - apr_rate
     - A 240-RE rank-4 job with three prior beats per RE and L total 24, the
       prior source presenting a beat every cycle, measured at 3.0 cycles per
       RE (P3)
   * - apr_random_valid
     - Prior TVALID at 40% with the other streams at 70% and random TREADY
   * - apr_stall
     - A job without priors leaves under 300-cycle output stalls while the
       next job's prior stream stalls at its start for 600 cycles and then
       resumes, every group bit-exact (P5)
   * - apr_hold_prior
     - The apr_hold case under the hold_prior scenario. A 96-RE job without
       priors leaves while the next job's prior stream waits at its start,
       and TREADY is held low until admission stops with REs still waiting at
       the RX input. The prior stream then resumes and must stop once the
       prior input is full, and TREADY is released. Every group must be
       bit-exact and none lost (P5)
   * - apr_err_short_W, apr_err_short_W_alone
     - Prior TLAST on the middle beat of a group at the start, middle or end
       (W) of a job, with a prior job behind it or only a job without priors
   * - apr_err_long_N, apr_err_long_N_alone
     - One beat, one group and several groups past the job's last beat
   * - apr_err_cut_W, apr_err_cut_group_W, apr_err_cut_tag_W
     - A prior start inside a group, between two groups, and with the tag of
       no queued job inside a group, at the start, middle and end of a job
   * - apr_err_no_start, apr_err_tag, apr_err_missing
     - A prior job that loses its start, starts with an unknown tag or sends
       nothing, skipped by the next prior start while a job without priors
       runs between them
   * - apr_err_stray
     - Prior beats without a start before any commit, dropped without an
       error, then stray beats between two prior jobs
   * - apr_run_late_start
     - A prior start with the tag of no queued job and as many beats as the
       oldest prior job's, TLAST on the last. That job gets zero priors,
       flagged, with APR_START, and its own prior beats, behind a late start,
       are dropped silently before a good job with priors
   * - apr_silent_long
     - Prior beats past a job's last beat, as many as the next prior job's
       with TLAST on the last, dropped silently so that the next job keeps its
       priors. A last job with priors whose prior start is lost follows, and
       its prior beats are a run that gives it zero priors, flagged, with
       APR_START
   * - apr_err_rx_short, apr_err_rx_cut, apr_err_rx_half,
       apr_err_rx_short_apr_long, apr_err_rx_short_apr_short
     - The RX stream ends a prior job early, and the rest of its prior beats
       are framed and dropped, with and without errors of their own
   * - apr_flush_prior, apr_reset_prior
     - The apr_flush case under the flush_prior and reset_prior scenarios
   * - apr_reset, apr_flush_gap
     - The apr_jobs case under the older scenarios
   * - apr_flush_output
     - The apr_flush case under flush_output, so that the flush comes with
       beat 1 of a three-beat group of a job with priors on the bus. The
       scenario fails at once on a case whose first job has shorter groups
   * - gate_apr, gate_apr_reset, test_en_gate_apr
     - The gate_change jobs with priors on every other job, under the gating
       monitor, after a reset, and with the test enable high
   * - test_en_apr_jobs, test_en_apr_jobs_random, test_en_apr_reset_prior
     - The same with the test enable high beside a block with it low

Lost starts
-----------

A job whose start beat is lost, or whose start names no queued job, is ended by
the run of its own beats when the run's end mark completes the job's length.
The RX input then gives it one fill RE at index 0, and the channel and prior
inputs give it zero groups, flagged. The cases below lose the starts on one
input at a time and check that every job leaves, so that no context stays held.
Each case runs as the first jobs after reset at full rate with latency checked,
and behind a clean job under random valid and ready (the ``_behind`` names).
The beats of a lost start wait for a commit (the gate field of ``rx.txt``,
``ch.txt`` and ``apr.txt``), so that each run meets its job in the queue. In
the cases whose name holds ``full`` the first lost job waits for the last
commit, so its run comes while twelve jobs hold the contexts and a thirteenth
descriptor waits in the shadow. STATUS must then read SHADOW_PENDING with
twelve contexts in use. Once that descriptor is copied, ERR_STATUS must read
the input's start error alone and ERR_JOB the first lost job's tag. Every case
checks DONE_JOB and an idle STATUS at the end, and has a watchdog of 20,000
cycles, which a hang exceeds.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Coverage
   * - lost_apr_full, lost_apr_full_behind
     - Twelve rank-1 QPSK jobs of 4 REs in one group, the first with priors,
       and a thirteenth job with priors held in the shadow. The first job's
       four one-beat prior groups come without a start flag, with TLAST on
       the fourth. That job must leave with zero priors, flagged, and
       APR_START, and the other twelve bit-exact without a flush
   * - lost_apr_full_tag, lost_apr_full_tag_behind
     - The same with the first prior beat a start with tag 250, which no job
       takes. ERR_JOB still holds the first job's tag
   * - lost_apr_free, lost_apr_free_behind
     - A job with priors whose four prior groups come without a start flag,
       then a job without priors, with contexts free. Both must leave, the
       first with zero priors, flagged
   * - lost_apr_free_q1024, lost_apr_free_q1024_behind
     - The same with a rank-4 1024-QAM job, whose prior groups are three
       beats, so its run is twelve beats
   * - lost_rx_full, lost_rx_full_behind
     - Twelve 4-RE jobs in every mode at two and four antennas, in groups of
       1, 2 and 4, send their RX beats without a start flag while they hold
       every context, and a thirteenth job waits in the shadow. Each must end
       with one fill RE at index 0 and RX_START, and the thirteenth job runs
       bit-exact
   * - lost_rx_full_a8, lost_rx_full_a8_behind
     - The same with eight-antenna jobs, so each run is eight beats and its
       first beat can be taken before the input sees it
   * - lost_ch_full, lost_ch_full_behind
     - The lost_rx_full jobs with their channel packets sent without a start
       flag and the RX stream intact. Every RE of each job must use a zero
       group, flagged, with CH_START set

Passed jobs
-----------

Each input marks the tag of a job that it passes without the job's own start,
and the tag of a job that a start which skipped jobs has started. A start of
the oldest queued job that skipped nothing clears every mark, and only a start
with a marked tag is late. A damaged start that carries the tag of an earlier
job therefore begins a run once a job has started in order since, and the run
ends the job it was meant for. A skipped job's start stays late however many
jobs pass without their own starts before it comes. The prior input's queue
holds up to sixteen jobs, so the prior stream may lag the RX stream by any
number of jobs that the RX input has ended.
The cases below use rank-1 QPSK jobs of 4 REs in one group and the lost-start
conventions above (gated beats, from reset and behind a clean job, DONE_JOB,
idle STATUS and the 20,000-cycle watchdog). Where the start error is the only
one by the time the last commit is accepted, ERR_STATUS and ERR_JOB are read
then.

The apr_queue cases hold the prior stream on the gate of the last commit. That
commit belongs to a job without priors that is placed last only so that its
commit is accepted late enough. When it is accepted, every job with priors is
queued and every job ahead of the twelve last ones is done. These cases run
from reset only.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Coverage
   * - recent_apr_full, recent_apr_full_behind
     - A job with priors (tag 1) is done. Then twelve jobs hold every context
       and a thirteenth with priors waits in the shadow. The first of the
       twelve has priors, and its four prior groups come behind a start with
       tag 1. It must leave with zero priors, flagged, and APR_START, and
       ERR_JOB must read its own tag (2). The others run bit-exact
   * - recent_rx, recent_rx_behind
     - A job (tag 1) is done, then the last job (tag 2) sends its RX beats
       behind a start with tag 1. No later job is committed. The job must end
       with one fill RE and RX_START
   * - recent_ch, recent_ch_behind
     - The same on the channel input, whose one packet carries the start flag,
       the end flag and tag 1. Every RE of the job must use a zero group,
       flagged, with CH_START set
   * - late_far_rx, late_far_rx_behind
     - A job's RX beats are lost, so the next start skips it, and thirteen
       jobs follow whose RX starts are lost, each ended by its own run. No
       start of an oldest queued job comes between. The skipped job's start
       then comes with four beats and TLAST, ahead of the beats of a queued
       job of the same length. The late start must be dropped with RX_START,
       and the queued job must run bit-exact. ERR_JOB holds the skipped job's
       tag
   * - marks_cleared_rx, marks_cleared_rx_behind
     - A job (tag 1) whose RX start is lost is ended by its run, and a good
       job (tag 2) starts in order, which clears the marks. The next job
       (tag 3) sends its four RX beats behind a start with tag 1, while it and
       eleven 8-RE jobs whose RX starts are lost hold every context and a last
       job waits in the shadow. ERR_STATUS is cleared before the last commit.
       The start must begin a run that ends the job with one fill RE and
       RX_START, so ERR_JOB must read tag 3, each 8-RE job is ended by its own
       run, and the last job runs bit-exact
   * - marks_flush_rx
     - The flush_commit scenario. A job (tag 1) whose RX start is lost is
       ended by its run before the flush. After the flush a job of the same
       length is committed, and the first job's own start and four beats come
       ahead of its beats. The mark survives the flush, so the start must be
       dropped with RX_START and the new job must run bit-exact. The reset
       side, where the same start begins a run, has no test, because the reset
       scenario sends the whole case again from its first beat and so marks
       the job again before its start comes
   * - skip_marks_started_rx, skip_marks_started_rx_behind
     - The first job's RX start carries the second job's tag, so it skips the
       first job, which ends with one fill RE, and starts the second job with
       the first job's beats. The second job's own start and beats follow.
       That job was marked when it started, so its start must be dropped as
       a late start and the third job, of the same length, must run
       bit-exact
   * - late_cleared_ch, late_cleared_ch_behind
     - The first job's channel packet is lost, so the second job's start
       skips it. The last job then sends the first job's packet, whose start
       is late and clears its mark, and its own packet behind a start with
       the first job's tag (1). That start must begin a run that ends the
       job, so every RE of the first and last jobs uses a zero group, flagged,
       with CH_START set
   * - apr_queue_one
     - A job with priors whose RX beats come without a start is ended by their
       run, and twelve jobs with priors follow. The prior stream then sends
       all thirteen jobs' prior beats, framed correctly, while the queue holds
       thirteen jobs. Every job must leave, with RX_START alone
   * - apr_queue_eight
     - Twenty jobs with priors, and the RX beats of the first eight lost, so
       the ninth job's start skips them. Sixteen are queued when the rest are
       committed, so the first four leave the queue unpassed and their prior
       beats are dropped as quiet starts. Every job must leave, with RX_START
       alone
   * - apr_queue_plain
     - A job with priors that the next RX start skips, fourteen jobs without
       priors, a second job with priors and twelve more without. The prior
       stream waits until the first fifteen jobs are done, so the RX input has
       passed fourteen jobs since it ended the first. Both jobs' priors then
       come correctly. Every job must leave, with RX_START alone
   * - apr_queue_evicted
     - The apr_queue_eight jobs with the prior TLAST on the third of four
       beats of the job with tag 2, which has left the queue, and of the job
       with tag 6, which is still queued. ERR_STATUS is cleared once RX_START
       has been read, and the prior stream goes after that. The beats of tag
       2 must raise nothing, so ERR_STATUS must then read APR_SHORT alone and
       ERR_JOB tag 6. The inputs have random valid. TREADY stays high,
       because the testbench finds the slot grid at the first RX admission,
       which comes after the eight fill REs
   * - apr_wrap_14, apr_wrap_15, apr_wrap_15_two
     - Fourteen or fifteen jobs with priors pass in order, so the prior
       queue's entries wrap. Then one or two jobs with priors (tags 15 and
       16, or 16, or 16 and 17) send their prior beats behind those of the
       8-RE job committed after them, whose start sits past the wrap. These
       jobs and the one behind them are 16-QAM at rank 2, where the priors
       change the LLRs. That
       start must skip them, so they leave with zero priors, flagged, and
       APR_START, and their own starts that follow must be dropped as late
       starts. A last job with priors and twelve jobs without priors run
       bit-exact. The last commit is accepted only after the skipped jobs
       are done, and then ERR_STATUS must read APR_START alone and ERR_JOB
       the first skipped job's tag. apr_wrap_15_two has random valid

Reset from unknown state
------------------------

``tb_reset_x`` (test ``reset_x``) starts the whole block with every register
unknown, holds reset for two to four cycles and raises it with a request on
every port in the first cycle after it: a COMMIT of the reset descriptor, an ID
read, the job's one RE and the first beat of its channel group, and TREADY on
the LLR stream. From the first reset edge to 600 cycles after reset it checks
on every cycle that the AXI4-Lite ready and valid outputs, every TVALID and
TREADY, ``o_llr_tlast`` and ``o_irq`` are known, and that every port is closed
and ``o_llr_tvalid`` and ``o_irq`` are low while reset is low and in the cycle
after it. The job must give one LLR beat with TKEEP 0x0003, end-of-group and
TLAST, ``o_irq`` must rise once IRQ_ENABLE is set, and IRQ_STATUS and
ERR_STATUS must read JOB_DONE and SHADOW_FREE alone at the end. A one-cycle
reset is not used, because the RTL's assertions read the reset's value at the
end of the edge's time step and so check the unknown state before it.

``reset_x_test_en`` runs the same bench with ``+lcw_test_en=1``, which sets
``i_test_en`` high before the first edge and holds it, so that every gated
register is clocked from unknown through reset. The checks are the same.

Synthesized netlist
-------------------

Two targets run outside CI on the whole block as ``make synth`` leaves it, with
the platform's regular-threshold cell models and the macro models of
``rtl/asap7``, with the cells' timing off. ``make netlist-test`` runs ``tb_top``
on the ``q1024_jobs`` case (sixteen 12-RE jobs with 1024-QAM in every mode)
with input TVALID and output TREADY at 70%, checked
bit-exact against the same ``expected.txt``. ``make netlist-reset`` runs
``tb_reset_x``. Both drive ``i_test_en`` low. Both fail if the netlist or a
cell model is missing, or if an RTL file is newer than the netlist.

The netlist build defines ``LCW_NETLIST``, which a testbench uses to leave out
anything that reaches into the design hierarchy. In ``tb_top`` that is the
clock-gating monitor, which binds a probe into every ``lcw_clock_gate``, so a
netlist run does not check the gating. The netlist run compiles no design
package either, so it has no ``LAT`` and leaves out every latency and schedule
check. ``tb_reset_x`` watches the ports alone.
A netlist run does not check the RTL's own assertions, which synthesis drops, nor timing. Synthesis
turns registers whose value never changes into constants, so they start known
in the netlist where the RTL starts them unknown.

R12 is a choice of detection rule, measured by the floating-point BER runs of
``make ber``, and the timing half of R11 is checked by synthesis.

Constrained-random regression
-----------------------------

The directed cases above are fixed lists of a few dozen jobs. The random
regression lets the reference model draw the jobs instead, one case per seed, so
that the combinations of mode, rank, modulation, L vector, group size and RE
count that no directed case names are run too. ``make test`` runs ten seeds as
the tests ``top_random_N`` (seed N), chosen so that every flow and scenario and
a flush and a reset with jobs of every mode in flight are among them, and ``make
regress SEEDS="..."`` runs any other list outside CI (64 seeds from 1001 by
default, ``RANDOM_RES`` sets the REs drawn per seed). The generator
``dv/model/gen_random_cases.py`` writes each case into ``build/random`` when a
run needs it, so no random case is committed. It keeps drawing jobs until the
case holds 2,500 REs. Faults drop some of them. The ten seeds of CI send 24,615
REs in all, 191 of their 597 jobs have eight antennas, and nine of those lose
or repeat half an RE.

Each seed draws the following.

* Jobs: mode (single-user rank 1 to 4, multi-user rank 2 to 4 with any wanted
  layer, SFBC), two receive antennas for one job in five and eight for 40% of
  the others, a modulation per
  layer, RE counts from 1 to 2,000 with most below 50, group sizes from 1 to 255
  (both even for SFBC), and LLR scale and clip at their extremes (scale 0, 1,
  0xFFFF, clip 1, 2, 127) or at random. Tags are distinct within a case.
* Eight antennas come from a third random stream of the seed, like 1024-QAM
  below. An eight-antenna job takes no stray RX beats, and 40% of its RX faults
  become a lost half RE (the start flag and TLAST moving to the beat that is
  left) or a repeated half RE that is never behind the job's last beat.
* Modulations: 1024-QAM on one layer in five in every mode, and QPSK to 256-QAM
  evenly on the others. The 1024-QAM layers and L vector come from a second
  random stream of the seed, so the jobs, faults, flow and scenario of a seed
  stay those it drew before 1024-QAM was added.
* L vectors for all five modulations, since every vector is checked: the
  defaults, full expansion, or a random vector with entry 0 set, entries up to
  ``P``, zeros and gaps allowed, and a total from 1 to the smaller of ``P^2``
  and 24.
* Channels: i.i.d. Rayleigh at a random SNR, rank-deficient, all-zero,
  saturated samples with a tiny noise variance, exact metric ties, and a random
  noise weight (any ``NVI_M``, zero included, and any ``NVI_E``).
* Faults, at a rate of 0, 10% or 25% of the jobs, one per job or, in one
  faulty job in five, one on each input: every RX and channel fault of the
  directed error tests (early and late TLAST, lost TLAST, lost start, unknown
  tag, stray beats, a start inside a job, short and long channel packets, early
  and missing end flags, lost channel start), and a refused commit ahead of one
  job in twenty, with a descriptor that fails one commit check. The refused
  descriptors include modulation codes 5 to 7 on any layer and a 1024-QAM L
  vector whose sum exceeds 24.
* Priors for 40% of the jobs, from a fourth random stream of the seed, of the
  kinds random, second, weak, agree, disagree, mixed and zero (see Priors).
  A faulty job with priors may also get a prior TLAST inside the job or extra
  prior beats after it, since neither needs a later start to end. The prior
  stream runs at the flow's rate, and in the first pass of ``flush_random`` it
  sends every prior beat of the jobs up to the one that the RX cut falls in.
* Flow: full rate, random TVALID and TREADY, long output stalls, or a trickle
  on every stream.
* Scenario: plain, ``reset`` (the reset scenario above), or ``flush_random``.

The model cannot know when the block queues a job, so the case is built to make
the order of events fixed where the specification depends on it. Every commit
is followed by a poll of ``SHADOW_PENDING``, and each job's first beat on either
input (a start, a stray beat or a beat with a lost start) waits until that poll
saw the descriptor leave the shadow. The block has therefore queued the job
when its first beat arrives, as the model assumes. The first job never loses
its start, because dropping is silent after reset and a flush. No two jobs in a
row wait for a later start to end, so the contexts never fill with them.

The register actions still run ahead of the streams, so the twelve contexts
fill with jobs that wait for their data, and the next commit waits in the
shadow until a job is done. In the Verilator runs every one of the ten seeds of
``make test`` reads STATUS with all twelve contexts in use and a commit held
(cover points contexts_full_read and commit_held_read), and seeds 5 and 28 also
reach context_reused_buffered.

``flush_random`` runs a first pass over the first one to four jobs with the RX
stream cut at a random beat, the channel stream cut at a random beat from the
first group of the job that RX stops in to the end of that job, and the flush
written after a random delay with the output held for four cycles. Which REs
leave before the flush depends on timing, so the first pass checks only what
the specification promises: the LLR beats that leave are the expected ones in
order, a beat held on the bus still leaves, and a closing beat with TDATA and
TKEEP zero, TLAST, the flush flag, the job's tag, RE index 0 and no other flag
follows exactly when a packet is open. The flush is written only when no job
start is on either input, since a start held through the flush would open a job
in the next pass. The whole case then runs again and is checked bit-exact.

Every group is compared bit-exact with the model, and the scoreboard checks on
every beat, apart from the expected file, the tag and RE index, TKEEP, the
end-of-group flag, TLAST, that no LLR is zero or above the job's clip, and the
latency on every RE when the output is not back-pressured. At the end of a run
ERR_STATUS must equal the model's error bits, STATUS must read 0, and DONE_JOB
must hold the last job's tag and the number of jobs (not after
``flush_random``, where the jobs that finish before the flush depend on
timing).

A seed that fails is listed in ``dv/known_failures.txt`` and its minimal case
is added to the directed cases. Seeds 1002, 1028, 2042 and 2077 of ``make
regress`` found that channel errors in groups discarded after the RX stream
ended a job early set no ERR_STATUS bit when the aligner had seen the RX end
first. ``err_short_ch_short`` reproduces it, and it and the four seeds pass.

Seeds 1116 and 1150 found a fault of the testbench. It decided whether a beat
was held before the FLUSH write went out, and the block then presented a beat
in the write's own cycle, which rightly left after the flush. The testbench now
reads the bus after the write, and ``flush_edge`` places the write on each
cycle around the first beat.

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
   * - su_antennasA, mu_antennasA, sfbc_antennasA
     - An LLR beat of a job of each mode with two, four and eight antennas
   * - su_rank1_antennas8, su_rank4_antennas8
     - An LLR beat of an eight-antenna single-user job of rank 1 and of rank 4
   * - change_antennasA_toB
     - A job start of ``B`` antennas taken while REs of a job of ``A``
       antennas are still in flight, for every pair of two, four and eight
   * - rx_half_on_first, rx_half_missing, rx_half_first_last
     - An eight-antenna RE of the wrong length in each of its three forms: the
       half flag on a first beat, a second beat without it, a first beat with
       TLAST
   * - ch_short_five_beats, ch_long_five_beats
     - An eight-antenna channel packet cut short of five beats and one longer
       than five
   * - apr_su_rank1 ... apr_su_rank4, apr_mu, apr_sfbc
     - An LLR beat of a job with priors of each single-user rank, multi-user
       and SFBC
   * - apr_antennas2, apr_antennas4, apr_antennas8, apr_qam1024
     - An LLR beat of a job with priors at each antenna count, and of one
       whose first layer carries 1024-QAM
   * - apr_three_beats, apr_flagged_group
     - The last beat of a three-beat group of a job with priors, and a flagged
       group before the job's last
   * - apr_after_plain, plain_after_apr
     - A job with priors at the output right after a job without, and the
       other way round
   * - apr_waits, apr_waits_llr_held, apr_three_in_a_row, apr_last
     - A prior beat presented and not taken, the same while an LLR beat is
       refused, three prior beats taken in consecutive cycles, and a prior
       TLAST taken
   * - err_apr_short, err_apr_long, err_apr_start, err_apr_cut
     - ERR_STATUS read back with each prior stream error bit set
   * - flush_prior_waiting, reset_prior_first_cycle
     - A FLUSH write while a prior beat waits, and a prior beat presented in
       the first cycle after reset
   * - mod_qpsk ... mod_qam1024
     - An LLR beat whose first layer sent has each modulation
   * - keep_first_N
     - A group's first beat with TKEEP of N bytes, N = 2, 4, ... 16
   * - keep_second_N
     - A group's second beat with TKEEP of N bytes, N = 2, 4, ... 16
   * - keep_third_N
     - A group's third beat with TKEEP of N bytes, N = 2, 4, 6, 8
   * - group_one_beat, group_two_beats, group_three_beats
     - The last beat of a group of one, two and three beats
   * - three_beat_groups_back_to_back
     - Two three-beat groups in six consecutive cycles
   * - two_beat_group
     - Both beats of a group in consecutive cycles
   * - jobs_back_to_back
     - A job's TLAST beat followed at once by the next job
   * - llr_beat_held
     - An LLR beat held by TREADY low, then taken
   * - outstanding_most
     - 46 REs admitted and not yet out, as many as full-rate admission holds
       in ``LAT`` cycles. A long stall stops admission within three cycles of
       its first refused beat, so only the REs of the slots in flight and one
       more slot reach the buffer (47 in jobs_stall)
   * - outstanding_credits
     - 64 one-beat REs admitted and not yet out, every output credit taken,
       when refused beats keep pace with the free beat cycles (lag_fill)
   * - rx_waits, ch_waits
     - An input beat waiting for TREADY
   * - sfbc_pair_gap
     - An SFBC pair whose odd RE came later than the next slot
   * - flagged_group
     - A group with the error flag that is not the job's last
   * - fill_group
     - A group with the error flag and TLAST
   * - err_desc ... err_rx_half
     - Each ERR_STATUS bit read back set
   * - aw_before_w, w_before_aw, aw_with_w
     - Write address before, after and with the write data
   * - write_slverr
     - A write answered with SLVERR
   * - shadow_pending_read
     - STATUS read with SHADOW_PENDING set
   * - contexts_full_read, commit_held_read
     - STATUS read with all twelve contexts in use, and the same with
       SHADOW_PENDING set, a commit held until a job is done
   * - context_reused_buffered
     - 14 jobs committed and not yet closed at the output. The contexts and
       the shadow hold at most 13, so at least one job was retired while its
       groups still wait in the output buffer and its context was copied anew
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
   * - flush_half_held, reset_half_held
     - A FLUSH write and a reset while the first beat of an eight-antenna RE is
       taken and its second is not
   * - gate_cover: GROUP_open, GROUP_closed
     - An RE of each mode (single-user, multi-user, SFBC, 2x2) that opens at
       least one gate of the group, and one that leaves at least one gate of
       the group closed throughout, for each of the gate groups of the RE
       table. ``rot_ant_hi`` and ``rot_ant_mid`` have no 2x2 open bin and
       ``rot_ant_mid`` closes only for 2x2
   * - qam1024_cover: su_positionK, x2_su_positionK
     - A single-user RE of each rank above K with 1024-QAM at tree position K,
       with four and with two antennas
   * - qam1024_cover: mu_wantedW, x2_mu_wantedW
     - A multi-user RE of each rank above W whose wanted layer W carries
       1024-QAM, with four and with two antennas
   * - qam1024_cover: mu_positionK, x2_mu_position0
     - A multi-user RE of each rank above K + 1 with an interfering 1024-QAM
       layer at tree position K
   * - qam1024_cover: sfbc
     - An SFBC 1024-QAM RE with four and with two antennas

The ``qam1024_cover`` points are taken on each RE when the gating monitor has
checked its gates, from the RE's context in ``gates.txt``, because only the
model knows which tree position the ordering gives each layer.

The random regression's points are in ``dv/top/tb_top_random_cover.sv`` and
are counted on the last beat of a group.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Random point
     - Meaning
   * - su_rankR_M
     - A single-user job of rank R (1 to 4) whose first layer has modulation M
       (qpsk, qam16, qam64, qam256, qam1024)
   * - mu_rankR_M
     - A multi-user job of rank R (2 to 4) whose wanted layer has modulation M
   * - sfbc_M
     - An SFBC job of modulation M
   * - su_two_antennas, mu_two_antennas, sfbc_two_antennas
     - A two-antenna job of each mode
   * - su_eight_antennas, mu_eight_antennas, sfbc_eight_antennas,
       su_eight_antennas_flagged
     - An eight-antenna job of each mode, and a flagged group of an
       eight-antenna single-user job
   * - clip_one, clip_max
     - A job with LLR_CLIP 1 and 127
   * - group_one, group_max
     - A job with GROUP_SIZE 1 and 255
   * - job_one_re
     - The TLAST group of a one-RE job
   * - su_priors, mu_priors, sfbc_priors, priors_flagged_inside
     - A job with priors of each mode, and a flagged group before the last of a
       job with priors
   * - su_flagged_inside, mu_flagged_inside, sfbc_flagged_inside
     - A flagged group before the job's last in each mode (a channel fault)
   * - su_flagged_last, mu_flagged_last, sfbc_flagged_last
     - A flagged group with TLAST in each mode (an RX fault or a fill RE)
   * - su_flush, mu_flush, sfbc_flush
     - A flush with a job of each mode committed and not yet closed
   * - su_reset, mu_reset, sfbc_reset
     - A reset in mid-traffic with a job of each mode committed and not yet
       closed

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
regs    contexts_full        All twelve job contexts in use
qr      rank1_taken ...      A group taken for a job of each rank
        rank4_taken
qr      two_antennas_taken   A group taken for a two-antenna job
qr      group_waits          A group presented and not taken
qr      all_records_in_use   Every factorization record written and not released
qr      store_read_deferred  A store read put off by a store write
qr      flush_in_flight      A flush with groups taken and not released
chyp    rank2 ... rank4      An RE of each rank at the unit's input
chyp    qam256_on_top        An RE with 256-QAM at the top position
======  ===================  ===================================================

Mutants
-------

``make mutants`` runs the one-line faults of ``dv/mutants/table.tsv``. Each row
names a line of the RTL, its old and new text and a test, and
``dv/mutants/run.sh`` applies the row to a copy of ``rtl/`` and runs that test on
its seeds. A row is killed when some seed fails. A row whose waiver column
starts with ``equivalent:`` passes only when its proof runs again and closes,
either by a miter of its own (``dv/mutants/ID.sby``) or by the equivalence
checker on a netlist of its module, or of the enclosing module that
``dv/mutants/scopes.tsv`` names (``dv/mutants/equiv.sh``). At most two rows may
be waived on argument. A row whose waiver column starts with ``open:`` is
believed equivalent but has no closed proof, and the README lists it as a
known issue.

``dv/mutants/draw.py`` drew the table once, with seed 1729, as 15 control and 15
datapath rows, and it has never been redrawn. Later draws only append rows
(``draw.py --changed``), taken from the lines that a release changed. When a
line moves or is rewritten, its row follows the fault to the line that now does
the same job and stays in the table, and the row's old and new text change
with it. Before that rule, a row whose line was gone left the table. Seven rows
left that way, and each is kept as a comment line. In release 1.2 rows m54 to
m60 were written by hand to bring their faults back on the lines that now do
those jobs, and each is killed by the test of the row it brings back.

.. list-table::
   :header-rows: 1
   :widths: 12 26 62

   * - Release
     - Rows added
     - Lines
   * - 1.0
     - m01 to m30
     - The first draw, 15 rows per pool
   * - 1.0
     - m31
     - One control row, drawn when m14 left
   * - 1.1
     - m32 to m35
     - One control and three datapath rows, drawn when m02, m22, m26 and m30
       left
   * - 1.1
     - m36 to m41
     - Three rows per pool over the lines of the 1024-QAM change
   * - 1.2
     - m42 to m47
     - Three rows per pool over the lines of the eight-antenna change
   * - 1.2
     - m48 to m53
     - Six datapath rows over the lines of the accuracy closure, which changed
       no line of a control unit
   * - 1.2
     - m54 to m60
     - Written by hand, one for each row that had left
   * - 1.2
     - m61 to m65
     - Three control and two datapath rows over the lines of the
       twelve-context change. Most of that change in the datapath units
       reads a context through ``ctx_desc`` or adds assertions, which leaves
       only two lines that an operator can change, so the datapath pool got
       two rows
   * - 1.3
     - m66 to m71
     - Three rows per pool over the lines of the prior input
   * - After 1.3
     - m72 to m77
     - Six control rows over the lines of the run and late-start change.
       That change touched only the aligner's three receivers, so the
       datapath pool had no line to draw from
   * - After 1.3
     - m78 to m83
     - Six control rows over the lines of the passed-job marks change, which
       touched only the aligner's receivers and their tag marks, so the
       datapath pool again had no line to draw from

The table below lists every row whose fault text or test changed and every row
that left and came back. Rows that only moved to another line number are not
listed.

.. list-table::
   :header-rows: 1
   :widths: 8 74 18

   * - Row
     - Change
     - Release
   * - m12
     - The test ``top_err_s1`` was replaced by ``top_err_stray``, the stray-beat
       case that kills it
     - 1.0
   * - m04
     - Open in 1.0. In 1.1 the test ``top_err_tag`` was replaced by
       ``top_err_ch_cut_stray``, which killed it, and the row was open again
       once every job start cleared silent dropping. Proved equivalent by the
       miter of ``dv/mutants/m04.sby`` in 1.2
     - 1.0, 1.1, 1.2
   * - m14
     - Left when the controller's flush counter moved to the register unit,
       and m31 was drawn. Back as m55, on the register unit's reset branch
       that clears the flush counter
     - Left 1.0, back 1.2
   * - m02
     - Left when the packer's TKEEP became one compare against the beat's lane
       offset. Back as m54 on that compare
     - Left 1.1, back 1.2
   * - m22
     - Left when the odd RE's imaginary x2 distance in the SFBC combining moved
       onto the shared level products. Back as m56 on that distance, which is
       the line and the fault of m40, drawn over the 1024-QAM change, so m56
       repeats m40
     - Left 1.1, back 1.2
   * - m26
     - Left when the counter-hypothesis unit's R(k,k) select for the low flips
       moved a cycle ahead of the level products. Back as m57 on that select
     - Left 1.1, back 1.2
   * - m30
     - Left when the SFBC combining's test against a lower slot came to read
       the shared order bits (``low_first``). Back as m59, which turns the
       ``&&`` between the grid bit and the order bit into ``||`` as m30 did
     - Left 1.1, back 1.2
   * - m18
     - The old and new text followed the rotation unit to its banked datapath
       (``PROD_N`` became ``BANK_PROD_N``)
     - 1.2
   * - m38
     - Drawn in 1.1. Left when the controller's credit bit from a lag count of
       zero became one bit per beat count, because the lag count now credits
       free beat cycles. Back as m60, which turns that bit's ``<=`` into ``>``,
       the same negation that m38 made of ``==``
     - Left 1.2, back 1.2
   * - m28
     - Left when the flip block's sum of M's two PEDs came to saturate through
       ``sat_add``. Back as m58, which puts the plain difference of the two
       PEDs in place of the saturating sum
     - Left 1.2, back 1.2
   * - m06
     - The raise flag of ``lcw_align_rx`` and its default went when a beat
       without a start became a run's beat. The flag's job passed to
       ``run_first``, the start error of a run's first beat, which is a
       continuous assignment and has no default. The row now sets
       ``run_first`` to 1 outside a run's beats, as the default of 1 did to
       the raise flag. The slot decision reads ``run_first`` too, for a run
       that completes its job, so the fault is live. ``top_r1_qpsk`` kills it
       with RX_START on a clean job, and it is no longer equivalent
     - After 1.3
   * - m12
     - The raise condition of a beat taken while a start is expected became
       ``run_beat`` of ``lcw_align_rx``, which tells a run's beat from a
       silently dropped one. The row inverts its quiet term as before
     - After 1.3
   * - m31
     - The channel receiver no longer takes a beat behind an early end flag
       in its zero-group state. The beat now waits there and is judged on
       the idle line for beats without a start, which is m08's line, so m31
       inverts that line's start term
     - After 1.3
   * - m32
     - The raise condition in the same branch became the choice between a
       silent drop and a run on the idle line (``queue_empty ||
       state_r.quiet``), its negation. The old fault turned the raise
       condition's ``&&`` into ``||``, so the row now turns this ``||`` into
       ``&&``
     - After 1.3
   * - m44
     - ``fill`` of ``lcw_align_rx`` gained a fourth term, the end of a run
       that completes its job (``run_done``). The row still turns the first
       ``||`` into ``&&``
     - After 1.3
   * - m68
     - The per-entry ``match`` of ``lcw_align_apr`` went when the tag search
       came to read a queued bit for each ring entry. Its job, a queued entry
       whose tag equals the beat's, is now the AND of ``queued`` and
       ``tag_equal`` in ``tag_hit``, and the row turns that AND into an OR
     - After 1.3
   * - m75
     - ``tag_hit`` is now the OR over that AND, on the same line as m68. The
       row still turns the OR into an AND
     - After 1.3

The waiver column changed as proofs were made. Rows m19 and m25 have been
equivalent since 1.0, and so was m06 until the run and late-start change took
its line away. They were proved by eqy until 1.2 and since then by the
equivalence checker on a netlist. Row m43 was recorded as equivalent by eqy in
1.2 and set back to open in the same release, because a bounded check of eqy's
partition of its register failed one cycle after a reset, and the equivalence
checker found ``o_adm_y`` of ``lcw_align_rx`` changed, until its own miter
proved it at the block's ports. Row m50 stayed open while the equivalence
checker gave no answer over ``lcw_top``, after 19 minutes in its default mode
and twice at a 25-minute budget, until its own miter closed it. It is open
again since its line moved to the package's ``dist_sat``, which that miter does
not cover yet. Rows m05 and
m21 were waived on argument from 1.0 until their miters proved them in 1.2, so
no row is waived now. m04 was open or killed in turn until its miter proved it.

The twelve-context change rewrote none of the table's lines, but it moved 19 of
them, so those rows kept their old and new text and took new line numbers. The
padded context reads in the aligner's receivers and the tag decodes in the
controller come before most of them. The new rows m61 and m62 moved five lines
up when the aligner's descriptor reads went to the package's ``ctx_desc``.

.. list-table::
   :header-rows: 1
   :widths: 40 24 36

   * - Rows
     - File
     - Lines
   * - m03, m06, m07, m12, m43, m44
     - ``lcw_align_rx.sv``
     - 20 lines down
   * - m04, m08, m13, m15, m31, m32, m42
     - ``lcw_align_ch.sv``
     - One line up
   * - m05, m11, m60
     - ``lcw_ctrl.sv``
     - 100 to 101, 236 to 272, 281 to 317
   * - m48, m49
     - ``lcw_rot_buf.sv``
     - 5 lines down
   * - m57
     - ``lcw_chyp.sv``
     - 4 lines down

Every row on a file that the change touched ran again on the new RTL against
its own test, and so did m50, whose proof takes ``lcw_top`` as its scope. All
of them were killed or proved again. The m04 miter now takes the job ring over
all sixteen entries, because the channel receiver reads the ring by a 4-bit
number. With the old twelve-entry port the top four entries were tied to zero.

The five new rows and the tests that kill them are listed below.

.. list-table::
   :header-rows: 1
   :widths: 8 46 20 26

   * - Row
     - Fault
     - Test
     - First failure
   * - m61
     - ``lcw_align_rx``: the last term of ``slot_ok`` joined by ``||``, so a
       loaded record admits an RE off the grid and without credit
     - ``top_r1_qpsk``
     - Assertion that a slot's record is loaded
   * - m62
     - ``lcw_align_rx``: the grid term of ``slot_ok`` inverted, so REs are
       admitted in the two wrong phases
     - ``top_r1_qpsk``
     - The receiver's slot grid assertion and the controller's
       ``a_admission_grid``
   * - m63
     - ``lcw_ctrl``: the retire decode joined by ``||``, so the context that
       the packer last reported is freed in every cycle
     - ``top_jobs``
     - RX admissions off the slot grid
   * - m64
     - ``lcw_rot_buf``: the SFBC flag of the bound's first word inverted, so
       the bound sums the other mode's off-diagonal terms
     - ``top_acc_bound_x4``
     - LLR beats that differ from the model
   * - m65
     - ``lcw_qr``: the store word select inverted, so a record is written
       with its words in the wrong places
     - ``qr``
     - Padding bits of a record read back from the store, which must be zero

The run and late-start change rewrote the framing of the aligner's three
receivers to the interface's new rules for lost starts (Jobs and framing).
Five rows on them changed their text, as listed above, and 13 only moved.

.. list-table::
   :header-rows: 1
   :widths: 34 26 40

   * - Rows
     - File
     - Lines
   * - m03, m07, m43, m61, m62
     - ``lcw_align_rx.sv``
     - 234 to 262, 361 to 440, 358 to 437, 247 to 301, 246 to 300
   * - m04, m08, m13, m15, m42
     - ``lcw_align_ch.sv``
     - 259 to 313, 271 to 325, 422 to 541, 173 to 231, 377 to 496
   * - m66, m67, m68
     - ``lcw_align_apr.sv``
     - 356 to 481, 222 to 273, 161 to 193

Every row on the three receivers ran again on the new RTL against its own
test, and the miters of m04 and m43 proved their rows again. Both miters now
hold the receivers' new registers equal in the two copies, from power-up and
in their same-registers assertions. For m04 these are the channel receiver's
twelve passed tags and their valid bits. Without them the induction step fails
on ``a_same_state``, because the late-start search reads the tags. For m43
they are the RX receiver's passed tags, their valid bits, the pending
passed-tag bit, the late-start bit and the beat tag behind it. Without them
the base case fails at step 1, because the late-start bit picks the error tag.
The run and framing bits that the change added to each receiver's state
register are already covered, since the miters compare that register whole.
``make mutants UNITS=align`` then gave 22 of the 24 aligner rows killed and
m04 and m43 proved equivalent.

The six new rows and the tests that kill them are listed below. ``run_first``
of ``lcw_align_apr`` is read only by the receiver's assertions, so m74 is seen
there alone.

.. list-table::
   :header-rows: 1
   :widths: 8 46 20 26

   * - Row
     - Fault
     - Test
     - First failure
   * - m72
     - ``lcw_align_rx``: the test of a run's count inverted, so the count
       holds while it is above zero and wraps once it is zero
     - ``top_lost_rx_full``
     - The receiver's assertion that a run never counts past its job's
       length
   * - m73
     - ``lcw_align_apr``: a late start leaves a silent drop only when it
       carries TLAST, the opposite of the rule
     - ``top_apr_run_late_start``
     - The receiver's assertion on a late start's silent drop
   * - m74
     - ``lcw_align_apr``: the default of ``run_first`` set, so every cycle
       claims a run's first beat
     - ``top_lost_apr_free``
     - The receiver's assertion that a run's first beat raises APR_START
       alone
   * - m75
     - ``lcw_align_apr``: the tag hit taken as the AND of the queue entries'
       matches, so the start of a queued job is taken as a start of no
       queued job and begins a run
     - ``top_apr_err_tag``
     - The gating monitor finds the prior penalty gates of RE 0 closed,
       because the job's priors were replaced by zeros
   * - m76
     - ``lcw_align_apr``: the test for a start that ends a run joined by
       ``||``, so a start on an idle input is left in the hold register and
       never judged
     - ``top_lost_apr_free``
     - The testbench's watchdog
   * - m77
     - ``lcw_align_rx``: a run's count counts up in place of down
     - ``top_lost_rx_full``
     - The receiver's assertion that a run never counts past its job's
       length

The passed-job marks change replaced the receivers' lists of passed tags by
one mark per tag (``lcw_align_tags``) and gave the prior receiver a queue of
sixteen jobs with eviction (Jobs and framing). Rows m68 and m75 changed their
text, as listed above, and the other 22 rows on the three receivers only moved.
Two of them now share their text with another line, and each stays on the
branch whose job it had: m04 on the start inside a job at line 334 (line 421
clears the quiet bit for a run's beat), and m73 on the dropped start at line
447 (line 407 leaves the silent drop behind APR_LONG).

.. list-table::
   :header-rows: 1
   :widths: 34 26 40

   * - Rows
     - File
     - Lines
   * - m03, m06, m07, m12, m43, m44, m61, m62, m72, m77
     - ``lcw_align_rx.sv``
     - 262 to 265, 283 to 301, 440 to 462, 282 to 300, 437 to 459, 346 to
       365, 301 to 319, 300 to 318, 412 to 433, 413 to 434
   * - m04, m08, m13, m15, m31, m32, m42
     - ``lcw_align_ch.sv``
     - 313 to 334, 325 to 346, 541 to 552, 231 to 247, 325 to 346, 327 to
       348, 496 to 507
   * - m66, m67, m73, m74, m76
     - ``lcw_align_apr.sv``
     - 481 to 567, 273 to 335, 384 to 447, 250 to 313, 287 to 348

The miters of m04 and m43 now hold the marks equal in the two copies, from
power-up and in their same-registers assertions, where they held the passed
tags. For m04 these are the channel receiver's mark array (``u_tags``) and its
in-order, skip-start and late bits. For m43 they are the RX receiver's mark
array (``u_marks``) and its two pending pass bits. The RX receiver's skip flag
sits in its state register, which the miter compares whole. Both proofs closed
again, and every other row on the three receivers was killed by its own test.

The six new rows and the tests that kill them are listed below. m82 survived
``top_recent_ch`` and every other channel test, because only a start that
repeats the tag of an earlier late start, before any job starts in order, sees
the mark that the late start left. The case ``late_cleared_ch`` (Passed jobs)
was added for it. m80 survives every test and is proved equivalent below.

.. list-table::
   :header-rows: 1
   :widths: 8 46 20 26

   * - Row
     - Fault
     - Test
     - First failure
   * - m78
     - ``lcw_align_apr``: the full-queue test inverted, so a commit to a
       queue that is not full evicts the head job
     - ``top_apr_queue_eight``
     - The receiver's assertion that an evicted job has ended
   * - m79
     - ``lcw_align_apr``: the default of ``quiet_drop`` set, so every beat
       is handled as a quiet start, which leaves the input idle and clears
       the mark of the beat's tag
     - ``top_apr_queue_evicted``
     - The receiver's assertion that a dropped start names no queued job
   * - m80
     - ``lcw_align_ch``: the late-start bit set by a reset or flush
     - ``top_flush_channel``
     - None, equivalent
   * - m81
     - ``lcw_align_apr``: the branch of a dropped start taken only for a
       start that is both late and quiet, which never happens, so a late
       start goes on as a run
     - ``top_apr_run_late_start``
     - The receiver's assertion that a dropped start passes no job and
       leaves the input idle
   * - m82
     - ``lcw_align_ch``: a late start sets the mark of its tag in place of
       clearing it, so a later start with that tag is late again
     - ``top_late_cleared_ch``
     - The testbench's watchdog, because the last job waits for a start
       that never comes
   * - m83
     - ``lcw_align_rx``: the mark of a passed job inverted, so a job started
       in order is marked and a job skipped or ended by a run is not
     - ``top_recent_rx``
     - The receiver's assertion that a job started in order clears the marks

The late-start bit of ``lcw_align_ch`` is read only by the clear of a late
start's mark, and only in a cycle that executes a step or a beat. In the cycle
after a reset or flush no action is pending and the ready is low, so nothing
executes, and from the next cycle on both copies hold the decision's value. The miter
of ``dv/mutants/m80.sby`` holds every other register of the two copies equal,
and lets the two late-start bits differ only while no action is pending and the
ready is low. It proves every output equal by k-induction at depth 2, from one
power-up state of the two copies with every input free, resets and flushes
included. Its cover task reaches a difference of the bits and a later clear of
a late start's mark.
``make mutants UNITS=align`` then gave 27 of the 30 aligner rows killed and
m04, m43 and m80 proved equivalent.

Formal proofs
-------------

``make formal`` runs SymbiYosys on three proof harnesses in ``dv/formal`` and
runs each harness again in the simulator on random stimulus, three seeds of
40,000 cycles for the packer and of 80,000 for the aligner. A harness holds the
unit, small reference models and the environment as assumptions. Every property
is a clocked assertion of one expression, so the proof tool and the simulator
check the same text. A proof that fails, times out or ends undecided fails the
target, and so does a cover point that is not reached.

Sizes are reduced through the units' parameters where they have them and
otherwise through the environment. The controller's context count is its
``CONTEXTS`` parameter, so its proof runs at three contexts with the block's
4-bit tags, and its simulation harness at the full twelve. The packer and the
aligner have no size parameters, and their buffers and the twelve job contexts
are package constants, so those proofs run the full-size units with a small
environment.

.. list-table::
   :header-rows: 1
   :widths: 14 26 30 30

   * - Harness
     - Sizes and depth
     - What it shows
     - What it leaves out
   * - ``lcw_ctrl_formal``
     - Taps at 3 to 23 cycles, a four-cycle flush, three credits, three
       contexts (tags 3 to 15 name none). Unbounded (PDR, in three tasks)
     - Every admitted RE once at every tap, in order, at the tap's offset, and
       nothing from before a flush. Contexts, each copy into the lowest free
       one, the descriptor ready, no tag past the contexts allocated, admitted
       or retired, credits, the lag count and its credit bit for each beat
       count, and everything cleared from the second flush cycle on
     - The real offsets, the 64 credits and the twelve contexts, which the
       simulation harness runs
   * - ``lcw_pack_formal``
     - The twelve contexts, at most four groups held, flushes of 8 cycles.
       Bounded: 24 cycles from reset, and 18 cycles for the TDATA checks
       (``data`` task)
     - Every group leaves once and in order, with its own tag, RE index, error
       flag, TKEEP and end-of-group, and TLAST on the last beat of a job's last
       group only. One tag per packet. After a flush, one closing beat with its
       fields while a packet is open, within 8 cycles, and no other new beat
       before it. No beat in reset or the cycle after. A presented beat holds
       until taken, through a flush. With no backpressure since reset, a
       group's last beat is on the bus 6 cycles after it enters. No credit returned that was not
       held, and after 8 quiet cycles every credit back and 64 entries free,
       with the credits reloaded from ``o_buf_free`` and the same cycle's
       return during a flush
     - Anything past the depth: at most about six groups and one flush. More
       than four groups held, a full output buffer and the pointers' wrap,
       which the simulation harness reaches with all 64 credits and output
       stalls of up to 600 cycles. At the top level the output schedule stops
       admission first, so no top-level test fills the buffer
   * - ``lcw_align_formal``
     - Jobs of at most 4 REs in groups of at most 2, at most two jobs held in
       the twelve contexts, three record buffers, flushes of 8 cycles, tags 0
       to 3 on descriptors and start beats. Bounded: 18 cycles from reset, 16
       for the checks of passed jobs and replaced groups (``prove_frame``) and
       15 for the error checks (``prove_errors``)
     - No transfer on either input in reset, the cycle after or a flush. Groups
       only for jobs held and no more than ``ceil(RE_COUNT / GROUP_SIZE)`` per
       job. REs in order, within the count, the last one marked, none after it.
       Every RE but a fill RE is paired with a loaded record of its own job and
       of group ``floor(i / GROUP_SIZE)``. A start beat with a queued job's tag
       is taken on the channel input within two cycles of a ready QR unit for
       every group the jobs held may still be owed, plus 16 (32 cycles in the
       proof). On the RX input it is taken within 12 cycles in which the oldest
       queued job's first record is loaded and a credit is there. From a model
       of each input's framing (runs, tag marks, late starts, silent drops and
       the flush rule): a fill RE only for a job that its RX input ended with
       one, and REs, prior groups and channel groups only for jobs that their
       input started, skipped or ended by a run, so a shorter run ends none.
       Channel groups that a skip, a run or an early end replaces are zero and
       flagged, and replaced prior groups are zero. No framing error bit beyond
       the events of the beats judged, so none from the later beats of a run or
       from a silent drop. A job that a run ended or a start skipped gets its
       fill RE, its first zero group or its RE 0 with zero priors within 6
       cycles in which it can go, with no later start
     - Anything past the depth, which reaches the first REs after reset. The
       simulation harness, with all twelve contexts held and jobs of up to 24
       REs in groups of up to 6, reaches the rest. The two start bounds are
       longer than the depth allows, so only the simulation can break them
       (each run prints its longest waits). Reuse of a context while the
       channel receiver still owes groups of its old job is assumed away,
       because a group names its job only by context. The simulation harness
       therefore holds a context whose groups were dropped until the next
       flush. A context retires only once every input has passed its job,
       though the rules let a job stay on the prior queue after its context is
       freed, so the prior queue never holds more than twelve jobs, and neither
       the proof nor the simulation covers a job leaving the full queue, quiet
       marks or quiet starts. The proof's models keep the marks of tags 0 to 3
       alone, so it leaves out the other tags' marks, which the simulation
       harness keeps for all 256. Cases that the rules leave to the timing
       switch an input's model off until the next flush (see below)

Each proof task runs the engine that was fastest on it. The bounded proofs of
the packer and the aligner are run by yosys-smtbmc with Bitwuzla, which keeps
the packer's buffer RAMs as arrays. The controller's unbounded proof runs ABC's
PDR. PDR closes the seven tap records, ``a_taps_follow_admission`` and all the
other assertions each in under a minute when it proves them apart, but
took several minutes on all of them together, so they are three tasks
(``prove_taps``, ``prove_order`` and ``prove_state``). The packer's ``prove``
assertions are split the same way, because ``a_packet_tag`` alone takes half
the time of the whole set: ``prove_packet`` holds it, ``prove_watch`` holds
``a_group_tag``, ``a_group_keep``, ``a_group_beats`` and ``a_group_flags``, and
``prove_rest`` the others. ``make formal`` runs the tasks in parallel. The
tasks of one harness together hold every assertion, and each task checks the
size of its named groups first, so a renamed assertion stops it instead of
dropping out. The cover tasks keep Yices, which was faster on them than
Bitwuzla. The aligner's framing checks that cost most run as tasks of their
own at smaller depths: ``prove_frame`` holds ``a_fill_due``, ``a_fill_last``,
``a_re_started``, ``a_apr_started``, ``a_group_started``, ``a_ch_start_waits``,
``a_group_zero`` and ``a_apr_replaced``, ``prove_errors`` holds the
``a_error_event`` checks, and ``prove`` the others, the waits of jobs ended by
a run among them. The aligner's tasks leave out the check that each step's
assumptions can hold, which took a fifth of their time, because its cover task
shows them satisfiable. Its framing models keep the marks of four tags in
place of the rules' 256, and an assumption (``m_tags_kept``) holds the
descriptors' and the start beats' tags to those four. That took the three
tasks from 878, 744 and 1106 seconds with six marked tags of any value down to
the times below. With two jobs held, two tags still name no job.

The table gives wall-clock times in seconds, each measured beside the earlier
engine on the same machine while other jobs were running. Every task passed
with both. The packer's times with the earlier engine were taken at eight
contexts, and its Bitwuzla times at twelve, where the ``cover`` task took 38
seconds. The aligner's Bitwuzla times are those of its harness with the
framing models and the tag marks, where its ``cover`` task took 110 seconds.
Its bmc3 time is that of the harness before the models.

.. list-table::
   :header-rows: 1
   :widths: 30 16 12 26 16

   * - Task
     - Engine
     - Time (s)
     - Earlier engine
     - Time (s)
   * - ``lcw_pack.prove_packet``, ``prove_watch``, ``prove_rest``
     - Bitwuzla
     - 147, 60, 45
     - ABC bmc3, one task
     - 580
   * - ``lcw_pack.data``
     - Bitwuzla
     - 83
     - ABC bmc3
     - 197
   * - ``lcw_align.prove``, ``prove_frame``, ``prove_errors``
     - Bitwuzla
     - 621, 359, 437
     - ABC bmc3, ``prove``
     - 158
   * - ``lcw_ctrl.prove_taps``, ``prove_order``, ``prove_state``
     - ABC PDR
     - 28, 24, 7
     - ABC PDR, one task, eight contexts
     - 462

The bounded proofs still reach real faults: applied to a copy of the RTL,
mutant m54 (the fault of the former m02, on the TKEEP compare that release
1.1 rewrote) fails the packer's ``a_group_keep`` at step 10 of the
``prove_watch`` task, and mutants m03 and m07 fail the aligner's ``a_pair_group`` and ``a_pair_loaded``. With the engines
above, m03 and m07 fail those two at step 13, m36 fails the packer's
``a_stall_report`` at step 9, and m11 fails the controller's ``prove_taps`` and
``prove_state`` tasks. At three contexts, copies of the controller that take the
highest free context in place of the lowest, that read a retired job's tag by
the admission record's context, or that leave the last context out of the count
each fail ``prove_state``.

Each harness follows every group, record or job by one free index that the
proof holds constant (``i_watch``), so the proof covers every position and the
reference models stay a few registers wide. In simulation the testbench moves
the index to the next group or record as soon as the watched one has left.

The aligner harness also holds a model of each input's framing. It judges every
beat in the cycle the input takes it, against that input's queue, and knows
whether the input is in a job, a run or a silent drop, and which tags it has
marked. A model that stopped checking no longer knows the marks, so until a
start of the oldest queued job that skips none clears them all, a start of no
queued job whose tag it has not marked or cleared since stops it again. An
input may judge a beat on the port before it takes it, so a beat's fills, zero
groups and errors may come first. For each framing error bit the harness keeps
a credit of the events that the rules give to the beats taken and to the beat
on the port, and a bit raised with no credit left fails ``a_error_event``. The
bound of 6 cycles counts, on the RX input, the cycles in which the job's first
record is loaded and a credit has stood for a whole slot, because admission
sees the credits through registers, and on the channel input the cycles in
which the QR unit is ready, the factorization store has room and no older job
still owes groups.

A few cases turn on the implementation's timing, and there a model stops
checking its input: a start that names no queued job and a commit of its tag
while the beat waits on the port or in a hold register, a beat without a start
on the port in the cycle of the first commit, a channel start taken while its
queue is empty, a commit of a job with priors while the last prior beat taken
may still wait behind the zero groups of an ended job, and, after a flush that
may have cut a beat in a hold register, a beat without a start while a job is
queued. A stopped model starts again at the next flush, and its error credits
at the next reset. The simulation harness sends about one job in eight on each
input without its start flag, with a tag that no job has, behind stray beats,
after a copy of the whole job without start flags, or after the next job's
beats, so that the next job's start skips it and its own start comes late. Its
sources may keep a beat presented in reset. Each run prints how many runs ended a job, how many
late starts, other runs and silently dropped beats it saw, and how often a
model stopped.

Mutant m04, in the channel receiver, sets the quiet bit instead of clearing it
when a start flag cuts a channel packet short. That branch leaves the start beat
on the bus, the AXI4-Stream rules keep it there, and every decision that takes
it as a start rewrites the bit, so no output can change. ``dv/mutants/m04.sby``
proves this with a miter of ``lcw_align_ch`` and a copy that
``dv/mutants/equiv.sh`` makes from the table's row at run time. Both copies
leave the same power-up state through a reset, see the same inputs, and may be
reset or flushed again in any cycle. The assumptions are the source rules (TVALID, TDATA, TUSER and TLAST held from
TVALID to the handshake, also through a flush, and TVALID low in reset), and
every other input is free. The proof is unbounded, by k-induction at depth 2,
with helper invariants saying that every register but the quiet bits is equal
and that the quiet bits differ only while a start beat is held. A cover task
shows the copies part and meet again. A third task drops the rule that holds a
beat and must find a difference, and it does: the source withdraws the start
beat and offers one without a start flag, and only the unchanged module raises
CH_START. ``make mutants`` runs all three tasks, in about 90 seconds.
``top_err_ch_cut_stray`` stays the row's test, as it killed the mutant before
every job start cleared silent dropping.

Mutant m05, in the pipeline controller, adds the offset of the tap before
where ``fifo_depth`` should subtract it, so every tap FIFO after the first is
deeper: 5, 13, 22, 30, 38 and 60 records in place of 3, 5, 4, 4, 4 and 18. A
FIFO never holds more records than its window of the valid line, which with
admissions a slot apart is at most the unchanged depth, so the deeper FIFOs
hand out the same records in the same cycles. ``dv/mutants/m05.sby`` proves
this with a miter of ``lcw_ctrl`` and the copy that ``dv/mutants/equiv.sh``
makes from the table's row, at the package's tap offsets. Both copies leave the
same power-up state through a reset (the FIFO entries and pointers excepted),
see the same inputs, and may be reset or flushed again in any cycle. The one
assumption is the aligner's rule that the controller's own proof also makes: an
admission record arrives only in phase 1 of the slot grid that both run from
reset. Every other input is free, and every output is asserted equal in every
cycle. The helper invariants say that the valid line holds one bit per
admission on the grid, that each FIFO holds the records of its window, and that
each used slot of the mutant is paired with the slot of the unchanged FIFO that
was written with it and holds the same record. The proof is unbounded, by
k-induction at depth 2. A single task on every invariant was stopped unfinished
after ten minutes, so there are two. ``prove_control`` shows the pointers, the
valid bits and the pairing of one slot that the run holds but otherwise leaves
free, so the pairing holds for every slot. ``prove_records`` takes the pairing
of all slots as given and shows the records, the taps and the outputs. A cover
task reaches, at step 21, a record at the top stage's tap after the read
pointers of the two FIFOs behind it have parted. A fourth task lets admissions
come two cycles apart and must find a difference, and it does at step 14: the
unchanged FIFO of the top stage's tap overflows, and that tap shows a later
record than the mutant's. ``make mutants`` runs all four tasks, in about four
and a half minutes. ``top_rate`` stays the row's test.

Mutant m21, in the LLR unit, lets the loop that fills the constant label table
run one step further for QPSK to 256-QAM. The extra entry is label bit
mod + 1 (bit 1 for QPSK up to bit 4 for 256-QAM), and it is set only on slots
outside the modulation's grid, for example on every slot but 15 and 16 for
QPSK. Only the combining path reads the table, and it puts label bit k of each
dimension on LLR lanes 2k and 2k + 1. The extra bit therefore lands on lanes
2(mod + 1) and 2(mod + 1) + 1, which lie past the modulation's Qm, and the
unit sends those lanes as zero. The minimum trees also never pick a slot
outside the grid, but the proof does not rely on that. ``dv/mutants/m21.sby``
proves the mutant equivalent with a miter of ``lcw_llr`` and the copy that
``dv/mutants/equiv.sh`` makes at run time. Both copies leave the same power-up
state through a reset, and after it the reset, flush, test enable, descriptors
and every other input are free. The clock gates keep their latch model, with a
proof clock that toggles on every step. Two parts are cut out, because the
solver cannot show two copies of a wide datapath equal. The combining datapath
is replaced by free results that both copies share, which is sound because
both copies start it in the same state and, as the proof shows, feed it the
same inputs. The wide products of the gain and of both scalers are also
freed, and the copies' products are tied together whenever their operands
agree. The proof is unbounded, by k-induction over two clock cycles, with
helper invariants saying that every register but the combining scaler's
decisions is equal, that the scaler's run lines follow the call lines, and
that the decisions of a call differ only on lanes that its modulation drops.
A cover task shows the copies' decisions part. A third task runs SFBC 16-QAM
jobs with no flush and the test enable low, compares the decisions of a call
ahead of the mask, and must fail. It does at step 19, the tenth clock edge,
where a pair takes a minimum outside the grid and the copies' decisions differ
on lane 4 or 5, which 16-QAM drops. ``make mutants`` runs all three tasks in
about 160 seconds. The equivalence checker, given a netlist of ``lcw_llr``,
ran out of its 1200-second budget without an answer. ``top_r4_mods`` stays the
row's test.

Mutant m43, in the RX receiver, resets ``y_hold_pend_r`` to one instead of
zero. The register only chooses between the held first beat and the port's
beat for the received vector, so the mutant changes ``o_adm_y`` of
``lcw_align_rx`` in the slot after a reset or flush. That slot never holds an
admission, and the rotation unit reads the vector only with a valid tap, so no
port of the block can change. ``dv/mutants/m43.sby`` proves this in two
unbounded lemmas. ``prove_align`` runs ``lcw_align_rx`` and the copy that
``dv/mutants/equiv.sh`` makes from the table's row, beside ``lcw_ctrl`` with
the parameters ``lcw_top_mimo`` gives it, fed by the unchanged receiver. Every
other output of the receiver is equal in every cycle, and ``o_adm_y`` is equal
in every cycle in which ``o_tap_rot`` is valid. Its helper invariants say that
only the hold select and the vector's delay line differ, the select only while
no slot is pending, and each stage of the line only where the controller's
valid line is empty. ``prove_rot`` runs two copies of ``lcw_rot`` whose
received vectors may differ in any cycle without a valid tap, and shows every
output equal, with the helper invariant that every register is equal. The two
lemmas cover the block, because ``o_adm_y`` reaches only the rotation unit's
``i_y``, so every other unit sees the inputs it sees without the mutant.

Both lemmas start from one power-up state of the two copies and leave every
input free, resets and flushes included. The receiver's and the controller's
own inputs are not tied to each other, which only adds behaviour. For the
single clock of the proof, the rotation unit's clock gates become load enables
of the registers behind them (Yosys ``formalff -declockgate``), which keeps
their behaviour. An index past the end of a vector reads X, which the tool
would make a separate free value in each copy, so we take it as zero in both,
since the copies share that text and read it with equal operands.
``prove_align`` closes by k-induction at depth 2. ``prove_rot`` closes at
depth 1 with immediate properties, because with clocked ones the induction
step starts from values sampled a cycle earlier and the solver did not finish
comparing the two units' multipliers in 15 minutes. A cover task shows the
vectors part after a reset and a tap reads the vector later. Two tasks must
fail, and do: ``always`` compares the vector in every cycle and fails at step
5, and ``rot_read`` lets the vectors differ at a valid tap and fails at step 8.
``make mutants`` runs all five tasks in about three and a half minutes, most
of it in ``rot_read``. ``top_a8_flush_half`` stays the row's test.

Mutant m50, in the top stage's ranking, saturates a distance below
``-(2^19-1)`` to ``+(2^19-1)`` instead. The distance only reaches a lane
through a one-hot choice and then a square, and the two values have the same
square, so no output of ``lcw_top`` can change. ``dv/mutants/m50.sby`` proves
this with a miter of ``lcw_top`` and a copy whose ranking is the mutant, both
made by ``dv/mutants/equiv.sh`` at run time (``dv/mutants/scopes.tsv`` names
``lcw_top`` as the row's scope). The two copies start from one power-up state
and leave it through a reset. Every input is free except for two rules, which
``lcw_top`` sees in the block:

* Taps are at least three cycles apart out of reset. The controller passes
  every admission to each tap at a fixed offset (``a_taps_follow_admission``
  in ``lcw_ctrl``), and admissions fall on the slot grid
  (``a_admission_spacing`` and ``a_admission_grid``, and the schedule in
  ``doc/design.rst``).
* Every tap carries a non-negative R diagonal. ``doc/detection.rst`` shows why
  ``R(k,k)`` is never negative, the QR unit asserts it for every record it
  writes (``a_diag_non_negative`` in ``lcw_qr``), an RE is admitted only once
  its group's record is loaded (``doc/design.rst``), and the rotation unit
  only reorders the diagonal.

The reset, ``i_test_en`` and the job contexts are free, and so is a tap in
reset, because the controller's tap register still holds one in the first
cycle of a reset. For the single clock of the proof the clock gates become
clock enables (Yosys ``formalff -declockgate``), which keeps their behaviour.

The helper invariants say that every register but the distances is equal,
that each ranking distance of the mutant equals the unchanged one or is
``+(2^19-1)`` where that is ``-(2^19-1)``, and that a lane stage's distance,
square and metric agree whenever the stage carries a candidate. They are
proved unbounded by k-induction at depth 2 in six tasks, one per group of
invariants. Each task proves its own group from all groups two cycles back,
so the six together form one induction. They assume two lemmas, which other
tasks prove:

* A lane with a candidate chooses one value at most. ``ranks`` shows on the
  unchanged stage that a searching RE's allowed values have distinct ranks
  (k-induction at depth 6, with invariants on the selection store and ranking
  stages 3 and 4), and ``choices`` that one value at most follows in any
  state with distinct ranks.
* A square stage that loads equal distances, or ``-(2^19-1)`` and
  ``+(2^19-1)``, loads equal squares. ``square_lemma`` cuts every register of
  the two copies but the squares, so each cycle starts from any state, and
  takes one lane and dimension per cycle with all the others free.

The prove tasks cut the squarers and use the square lemma in their place,
because no solver here settles ``sq(f(x)) == sq(x)`` for a 20-bit ``x`` within
a minute, while each of its two cases takes seconds. The square lemma takes a
fixed lane and dimension per cycle for the same reason. With a free index,
Bitwuzla, Yices, Boolector and Z3 each left the equal case open after a
minute or more.

Two tasks must fail, and do. ``square_differ`` pairs ``-(2^19-1)`` with
``2^19-2``, whose squares differ, and fails the square lemma at the first
lane it takes in that case. ``parted`` runs from reset under the prove tasks'
own environment, lemmas and cut squarers, asserts that the two rankings give
equal distances, and fails at step 12, once a tap has saturated a distance.
It shows that the assumptions of the proof leave the mutated line reachable.
An earlier control that dropped the R rule and compared the outputs gave no
answer within three minutes at step 16 and was replaced by these two.
``equiv.sh`` runs the eleven tasks two at a time (``PROOF_JOBS``). Two full passes
took 10 minutes 22 seconds and 9 minutes 16 seconds, the second through
``dv/mutants/run.sh --one m50``, and the longest task just over 3 minutes. That
is more than the 5 minutes aimed at for one row in CI, because every task
elaborates both copies of ``lcw_top`` again, about 45 seconds each, and the
solver spends 1 to 2 minutes on each of the larger prove tasks and on
``choices``. ``top_acc_dist_limit`` stays the row's test.

Both proof paths were run on faults that are known not to be equivalent, from a
copy of the table in which killed rows were marked equivalent, and
``dv/mutants/equiv.sh`` failed every one. The equivalence checker reported a
difference in its check against the unchanged RTL for m07 and m12 in
``lcw_align_rx``, m17 in ``lcw_qr_scale`` and m53 in ``lcw_llr_min``. The m04
miter, run on m08 and m31 of ``lcw_align_ch``, passed its cover and withdraw
tasks and failed its prove task at the induction step. A bounded run of the same
miter under the source rules finds a real difference in the outputs, at step 2
for m08 and, with the helper invariants left out, at step 5 for m31. When
synthesis was handed the unchanged RTL in place of the copy, m07 passed the
check against the unchanged RTL and failed the one against the mutated RTL, so
the second check runs and can fail. A time-out fails a row too. With
``PROOF_BUDGET=1`` the script stopped itself after 3 seconds, with
``PROOF_BUDGET=8`` the checker gave up on m06 without an answer, and
``PROOF_TIMEOUT=5`` stopped every task of m04.

Not covered
-----------

* The gate cover points have no bin where the gating rule cannot reach it. No
  search gate opens for an SFBC RE, chyp_redetect_a opens only for flips of
  position 3 and so never in a 2x2 job, and the combining gates never open for
  a multi-user RE. A multi-user RE always searches, so top_search, chyp_obs,
  chyp_flip_shared and llr_search_scale are never closed for it.

* A SLVERR read response is reached only in the register unit's test, since
  no top-level case reads an unmapped address.
* No test loses the start beats of a job in every context, the state from
  which only a flush recovers.
* The synthesized netlist runs one top-level case (``make netlist-test``), not
  the whole suite.
* No netlist run raises ``i_test_en``, and no run changes it out of reset,
  which the specification leaves undefined.
* The random regression does not read ERR_JOB, because which input reports
  the first error depends on timing. It draws no descriptor write while the
  shadow is pending and no job start ahead of its commit, whose outcomes
  depend on timing too, and its first job keeps its start.
* The RTL lines that no test reaches are marked with ``%`` in
  ``build/coverage/report/annotated`` after ``make coverage``. Most of them are
  in the channel aligner (``lcw_align_ch``), the LLR minimum search
  (``lcw_llr_min``) and the functions of ``lcw_chyp_pkg``.
