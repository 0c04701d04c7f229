Design
======

The detector is a fixed schedule. The input aligner admits at most one RE per
slot of three cycles, and from the admission to the output buffer every unit is
a fixed-latency pipeline that never stalls. Backpressure on the LLR stream stops
admission, never the pipeline. The types are in ``rtl/lcw_pkg.sv`` and the
wiring in ``rtl/lcw_top_mimo.sv``.

Units
-----

::

   s_axis_ch -> lcw_align -> lcw_qr (factorization store, 16 records) --+
   s_axis_rx -> lcw_align ----------------------------------------------+-> lcw_rot
   lcw_rot -> lcw_top -> lcw_lower x3 -> lcw_chyp -> lcw_llr -> lcw_pack -> m_axis_llr
   s_axil <-> lcw_regs <-> lcw_ctrl (contexts, credits, slot line, flush)

==========  ===============================================================
Module      Job
==========  ===============================================================
lcw_regs    AXI4-Lite slave, shadow descriptor, commit checks, status,
            interrupts, errors, the flush window
lcw_ctrl    Job contexts, output credits, the slot line and its taps
lcw_align   Both input streams, job framing, group pairing, admission, errors
lcw_qr      Channel scaling, ordering, QR, the factorization store
lcw_rot     Record buffers and bounds, Q^H y per RE with its clamp, the per-RE
            sideband
lcw_top     Top position: parent and child ranks, slot map, first PEDs
lcw_lower   One lower position per instance: cancellation, slicing, PEDs
lcw_chyp    List minimum, flip paths, decision and per-bit minima
lcw_llr     LLR scaling and clipping, rank-1 and SFBC paths, SFBC pair store
lcw_pack    Layer reorder, output buffer with per-entry tags, AXI4-Stream
==========  ===============================================================

RAMs are instantiated only through ``lcw_ram_1p`` and ``lcw_ram_1r1w``, and
clock gates through ``lcw_clock_gate``.

Schedule
--------

Cycle 0 is the RX handshake. Handshakes fall on a grid of three cycles that
runs freely from reset, so any two admissions are a multiple of three cycles
apart. A flush does not move the grid. The aligner presents the admission record
(``lcw_slot_t``) to the controller in cycle 1. The controller keeps a line of
slot records and gives each unit the record at the cycle its input is due. A
unit's input at offset ``OFS`` is the record, its sideband and the lanes of
phase 0 in cycle ``OFS``, and the lanes of phases 1 and 2 in the two cycles
after. A unit's output appears at the next unit's offset.

=========================  ======  ==========
Point                      Offset  Latency
=========================  ======  ==========
Rotation input             3       10
Top stage input            13      14
Lower stage 1 input        27      12
Lower stage 2 input        39      12
Lower stage 3 input        51      12
Counter-hypothesis input   63      54
LLR input                  117     14
Packer input               131     6
Last beat transferred      137
=========================  ======  ==========

The taps are ``o_tap_rot``, ``o_tap_top``, ``o_tap_low[0..2]``, ``o_tap_chyp``
and ``o_tap_llr``. A unit takes its strobes from its tap and derives its lane
phase from the tap's valid. Nothing global fans out into the datapath.
Candidates travel on 8 lanes over the three phases of a slot, so a slot carries
up to 24. Between the search units the per-RE sideband (``lcw_sb_t``: rotated
vector, R, layer and modulation per position, group shift, PED shift, noise
weight) is valid in phase 0 only, and each unit registers what it needs. The
converted priors (``lcw_apr_t``) travel beside it with the same timing, on
their own gated registers, and are all zero for an RE without priors. Mode, rank, L
vectors and the LLR scale are read from the job context by the tap's context
tag.

The LLR unit is the exception to "the record at the cycle its input is due".
Its tap (``TAP_LLR``) is set to 116, one cycle before its input, and the unit
registers the record together with the context fields it reads (mode, rank,
modulations, LLR scale and clip). Its inputs from the counter-hypothesis unit
are both held for a whole slot. The sideband (``o_sb``) is valid in cycles 116
to 118, beside the early tap. The per-bit results (``o_soft``, the decisions
and metric differences of every position) take the place of the lanes and are
valid in cycles 117 to 119. The LLR unit registers the sideband on entry, so
its first stages start from its own registers, as if the record and the
sideband had arrived at 117.

Stage timing
------------

Every stage is sized for the 2.5 ns clock at the slow corner. A stage holds at
most one multiply (a 16x16 multiply takes about 1.5 ns) with no adder behind
it, or one add of up to 32 bits, or two levels of compare on values of up to 20
bits. A multiply by a PAM value is a shift-add and may share a stage with one
add. The counter-hypothesis unit therefore compares its 27-bit keys at one
level per cycle. The list and the flip groups compare every pair of members in
one cycle and select the leader in the next, and the list folds in one phase
and the decision one group per cycle. No add takes a rounding constant as a
third input. We shift first and then add the last bit shifted out instead,
because ``rnd(x, s) = (x >> s) + x[s-1]``. The QR unit's shared multipliers
take their operand selects from registers that are set a cycle ahead, so that
only a small mux stands before each multiply.

Several stages break these rules, and synthesis and layout decide whether
they close. The lane pipeline keeps three-input adds (below), the top stage's
metric adds both shifted PEDs and both penalties in one stage, the LLR unit's
PED stages square, shift and saturate in one stage, the LLR unit's x2
decision compares two sums of two PEDs and ORs in a saturation flag in one
stage, and the QR unit adds the per-antenna sums of four antennas in one stage
(up to 36 bits, a carry-save tree and one add). That last one keeps the QR
unit at the same number of stages for eight antennas as for four. Synthesized
alone, the LLR unit and the counter-hypothesis unit meet every stage at the
layout estimate, the x2 decision and the 20-bit squares included.

The QR unit's column shifts take no stage of their own. The scaling block
keeps one magnitude register per column and forms ``g``, every ``d_l`` and
every rounding shift ``g - d_l`` in one cycle, on values of at most six bits
after the leading-one search, and the rounding reads its shift from a
register. The pivot choice compares ``n_l >> 2 d_l``, which puts a four-way
shift mux ahead of its one compare level. The projection block rounds each
projection sum twice in the same cycle, by 15 for the update coefficient ``c``
and by ``15 + d`` for the R entry, with ``d`` taken from a register that
follows the sum down the adder tree.

The QR unit forms the group's LLR factor ``G``, PED shift ``s`` and prior
weight ``(Y, u)`` in ``lcw_qr_weight``, inside the scaling block and within
its eleven cycles, so the channel-group latency stays 106 cycles. Counted
from the cycle the group is taken, cycle 1 multiplies ``NVI_M`` by the scale,
2 rounds to ``G``, 3 finds ``msb(G)`` and normalizes ``Gn``, 4 reads the seed,
5 multiplies ``Gn`` by the seed, 6 forms ``s`` (``g`` is known by then) and
``2^15 - t``, 7 multiplies the seed by it and forms ``E``, and 8 gives ``Y``,
``u`` and the cap. The three products share one 16x16 multiplier, one per
stage. The weight is formed for every group, because the record carries it
whatever the job.

The lane pipeline (``lcw_lane_pos``) has eight stages. A candidate whose first
stage works in cycle ``c`` (``i_run`` high in ``c``) is in stage ``s`` in cycle
``c + s - 1``. The lane has no ``R(k,k)`` input. It reads ``R(k,k)`` times
the levels on ``i_lvl`` and times the odd magnitudes on ``i_odd`` (see Shared
level products).

===== =====================================================================
Stage Work
===== =====================================================================
1     ``R(k,j)`` times each symbol above, a shift-add by the 6-bit symbol
2     three partial sums per dimension with the cancellation signs, each a
      three-input add
3     the cancelled observation, a three-input add
4     compares against the 31 levels from ``i_lvl``, read in cycle
      ``c + 3``. Thresholds outside the modulation are forced, those below
      it to passed and those above to not passed, so the result stays a
      thermometer code.
5     the sliced value from the end of the thermometer code, and R times its
      magnitude from ``i_odd``. ``i_odd``, the PED shift ``i_pshift`` and the
      position's priors ``i_neg`` and ``i_pen`` are read in cycle ``c + 4``
6     add or subtract, saturated symmetrically to 21 bits, and beside it the
      prior penalty of each dimension's sliced value (up to five terms)
7     squares (40 bits), and the sum of both dimensions' penalties
8     both squares shifted by the PED shift, plus the penalty, saturated at
      ``MET_MAX`` (a three-input add)
===== =====================================================================

The penalty registers of stages 5 to 7 sit behind gates of their own that open
only for a candidate whose position has a non-zero converted prior, and a flag
on the free clock masks the penalty at the last add. The caller drives zero
priors for REs without priors.

The square of a 21-bit distance counts as the stage's one multiply. A square
folds its equal partial products, so it has 210 of them against the 256 of a
16x16 multiply and its tallest column holds 10 bits against 16. Only the final
add is wider, 40 bits against 32. Synthesis of ``lcw_lower`` alone puts the
square at 160.8 ps of slack in the netlist's own timing, its worst path. The
top stage's lanes square the same distances in a stage of their own and add
both PEDs in the next.

Stages 2 and 3 each hold a three-input add, which the rules above do not
allow. We accept it because the pipeline can't take a ninth stage. The
redetection banks of the counter-hypothesis unit chain three passes on one
pipeline, each starting as the last one's result comes back, and an RE enters
every three cycles. The passes of one RE then fall on different cycles of a
slot only if ``LAT_LANE_POS`` is not a multiple of three, and bank B's
back-to-back first passes need it to be 2 modulo 3. Nine would make RE ``n``'s
second pass meet RE ``n + 3``'s first. The next length that works is 11, which
moves bank A's result past the unit's 54 cycles.

Shared level products
---------------------

Slicing a PAM-32 dimension compares against ``R(k,k)`` times 31 levels and
selects ``R(k,k)`` times one of 16 odd magnitudes. ``R(k,k)`` is one value per
position and RE, so we form these products once, in ``lcw_rmul``, and every
lane that slices that position reads them. Some of them take two adds (22R is
16R + 4R + 2R), and a lane with products of its own would need eleven stages.

``lcw_rmul`` takes ``i_r`` (``R(k,k)``, never negative), and the products of
``i_r`` in cycle ``c`` appear in cycle ``c + 2`` (``RMUL_LAT``) on ``o_odd``
(R times ``2j + 1``, ``j`` = 0 to 15) and ``o_lvl`` (R times ``2j``, ``j`` = 1
to 15). The first register stage holds R and its two-term multiples 3R, 5R,
7R, 9R, 15R, 17R and 31R. The second forms every odd product from them with at
most one add, for example 11R as 3R + 8R and 27R as 32R - 5R. Every level
``2j`` is an odd number times a power of two, so ``o_lvl[j]`` is a wire from
one ``o_odd`` register shifted left (12R is 3R shifted by two). The module has
no clock gate of its own, and a unit may place it behind one of its gates.

Each lower stage has one ``lcw_rmul`` on ``R(k,k)`` of the stage's position,
shared by its eight lanes and placed behind the gate group ``lower_rprod``. The
multiplier takes R from ``rmul_in_r``, which loads a cycle after the slot
registers, and its odd products wait one more cycle in ``odd_r``, so that both
reach the lanes in the cycles below. These registers can't go behind
``lower_slot``, which opens for one cycle while the multiplier needs two.

The counter-hypothesis unit has five multipliers, all on the free clock:
``u_m_rmul`` for M's cancelled observations, ``u_top_rmul`` and ``u_low_rmul``
for the two flip blocks, and ``u_redetect.u_a_rmul`` and ``u_redetect.u_b_rmul``
for the redetection banks, one set for each bank's ten pipelines. The flip
blocks (``lcw_chyp_flip``) take only the odd products, on ``i_odd``, and read
them in their first stage. In any cycle every pipeline of a bank slices the
same position, and the cycles of a bank's three passes differ modulo 3, so a
bank's products carry one position of one RE per cycle.

The top stage's rank unit forms the same products in its own first two stages
instead of using ``lcw_rmul``, because each of its stages has its own gate.

The products are read in these cycles, counted from the RE's handshake. Phase
``p`` and pass ``j`` run over 0 to 2.

==============================  =============  =================  =================
Reader                          Position       ``i_lvl``          ``i_odd``
==============================  =============  =================  =================
Lower stage ``K``, phase ``p``  ``r - 1 - K``  ``OFS_K + 4 + p``  ``OFS_K + 5 + p``
``u_m_obs``, pass ``j``         ``2 - j``      ``74 + j``         ``75 + j``
``u_flip_top``                  3              not read           70
``u_flip_low``, pass ``j``      ``2 - j``      not read           ``79 + j``
Bank A, flips of position 3     2, 1, 0        80, 88, 96         81, 89, 97
Bank B, flips of position 2     1              89                 90
Bank B, flips of position 1     0              90                 91
Bank B, flips of position 2     0              97                 98
==============================  =============  =================  =================

Counter-hypothesis and LLR units
--------------------------------

The counter-hypothesis unit has two flip blocks, ``u_flip_top`` for position 3
and ``u_flip_low`` for positions 2, 1 and 0 in three passes. Each has ten flip
lanes, and flip lane ``f`` carries bit ``b_f`` of its position, so a 1024-QAM
position uses all ten and a QPSK position two. Bank A redetects the flips of
position 3 at positions 2, 1 and 0, and bank B those of position 2 at positions
1 and 0 and those of position 1 at position 0. Each bank has ten
``lcw_lane_pos`` pipelines, one per flip lane, each shared over the three
cycles of a slot. The flips of positions 1, 2 and 3 thus take 10, 20 and 30
lane passes per RE. The decision and the per-bit minima are taken over up to 64
members, the 24 list slots and the 40 flip paths.

The per-bit minima need no compare tree per bit. The list compares every pair
of the eight lanes of a phase once (28 pairs), and a flip group every pair of
its ten paths (45 pairs), by metric and then tie order. Every per-bit set then
takes the one member that is ahead of all the others in it.

Each redetection pass takes its operands (the observation, R row and
modulation of its position) from registers loaded in the cycle before the
pass. Each pipeline selects its input path by its own pass lines
(``a_pass_r`` and ``b_pass_r`` in ``lcw_chyp``), which are registered and
reset like the run bits. A select shared by the ten pipelines of a bank would
be the slowest path into their multipliers.

A flip lane has seven stages. With priors it scores two values of the flipped
dimension side by side, the nearest value with the bit flipped and the value
whose other label bits follow their priors (``detection.rst``, Second flip
value), each with its distance, square, PED shift and penalty, and keeps the
second only when its cost is strictly lower. The label match and the value's
encoding take the lane's second stage, and the cost compare its sixth. The
metric above the position and the other dimension's cost come from ``M``, and
both include ``M``'s penalties. The second value's registers sit behind gates
of their own (``g_prior_stage``) that open only for REs with priors.

The unit runs a fixed schedule, counted here from its input.

==============================================  ==========================
Step                                            Cycles
==============================================  ==========================
List minimum M known                            7
Top flip block, stage 1, M's priors, above      7, 8, 13
Low flip block, pass ``j`` (positions 2, 1, 0)  ``16 + j``, ``17 + j``,
                                                ``22 + j``
Bank A passes (positions 2, 1, 0)               14, 22, 30
Bank B passes                                   23, 24, 31
Priors and PED shift read by a pass             pass + 4
Group reductions                                39 to 41
Merge, decision, per-bit result                 42, 46, 48
Sideband and priors out                         53 to 55
Per-bit results out                             54
==============================================  ==========================

A delay line holds the per-bit result until cycle 54, the unit's latency.
The priors leave through their own gated delay line (``lcw_chyp_apr_delay``)
beside the sideband.

The LLR unit scales and clips up to 40 LLRs per RE. Its rank-1 and SFBC
combining paths evaluate all 32 PAM values of a dimension. The x2 decision
compares every pair of the 32 values in a single level, 496 compares per
dimension, and a value wins when it is strictly below every lower value and
not above every higher one. Each compare is a four-input sum of both REs'
PEDs, and the decision is one-hot at stage 3. A pair level followed by a
compare of its 16 winners would take less area, but two four-input compares
and the mux between them do not fit one stage. The x2 results are ready at
stage 5 and the x1 results at stage 8.

A value's metric is the sum of two PEDs saturated at ``MET_MAX``, and in SFBC
the sum can pass it. Each value therefore also gets a flag, set when its two
PEDs reach ``MET_MAX``, which is a two-input sum beside the compares. A compare
of two values finds the lower one not above the higher one whenever the higher
one's flag is set, because the higher one's metric is then ``MET_MAX``, which
no metric exceeds. The first level of each minimum tree uses the same
flag, and the tree's metrics saturate. When every value of the grid saturates,
the lowest value thus wins, as the tie rule asks. Rank 1 has no cancellation,
and ``R(0,1)`` then enters the datapath as zero, so the x1 stage needs no gate
on its cancellation terms.

With priors, each value's metric also gets its penalty before the trees
(``lcw_llr_prior`` forms the 32 penalties of each dimension from the RE's
position-0 priors). x2's decision for the cancellation stays distance-only,
its sent values take the odd RE's penalties and x1's the even RE's. The pair
store keeps the even RE's priors and PED shift beside its sideband. The third
stage of each tree takes the bit's own converted prior out of its signed
difference (the extrinsic value) and hands the magnitude, sign and an
extrinsic flag to the scaler, which then applies no floor. In the search path
a stage of its own (``lcw_llr_search``) does the same for the
counter-hypothesis unit's results, in place of 1.2's register of those
results, so the path keeps its cycles. The scaler's multiply of a 29-bit
difference by the 16-bit factor is split into a 16x16 and a 13x16 partial
product and summed in its second stage.

Each minimum tree (``lcw_llr_min``) is one decision tree over the 32 values.
The label bits ``c0`` to ``c3`` are constant on aligned blocks of 2, 4, 8 and
16 values, so the tree's block minima also give their per-bit minima, and only
``c4`` has leaves of its own. A lower modulation sits on the inner values,
where its bit ``j > 0`` is 1024-QAM bit ``j + 4 - m`` for modulation code
``m``, with bit 1 inverted, which does not change a metric difference. The
lower modulations thus use the 1024-QAM trees as they are, with no leaf mux
per modulation.

Input aligner
-------------

Each input judges a beat in the cycle before its ready rises, while the source
holds it, so the readies are registers and the RX handshake is the admission.
A decision is carried out in the cycle after it is made, and the next beat is
seen only after the handshake, so a beat judged this way costs two cycles at
least. A slot is decided in the last cycle of the grid and taken in its first.

An eight-antenna RE has two beats, and judging both before taking them would
need four cycles per RE. We therefore take the first beat without looking at
it. Whenever the first beat of an eight-antenna RE is due (an eight-antenna job
is in progress, or one is the oldest queued job on the RX side) and nothing is
held, the RX receiver sets a second ready register, ``hold_ready_r``, and takes
whatever beat comes into the hold register. The held beat is then judged as a
beat on the port would have been, and when it is a good first beat the beat on
the port is judged as its second beat in the same decision. At full rate the
stream runs as follows, with cycles counted on the slot grid.

=====  ================================  ===============================================
Cycle  RX stream                         Aligner
=====  ================================  ===============================================
0      Second beat of RE ``n`` taken     RE ``n`` admitted, ``hold_ready_r`` rises
1      First beat of RE ``n+1`` taken    Beat in the hold register
2      Second beat of RE ``n+1`` shown   Pair judged, slot decided
0      Second beat of RE ``n+1`` taken   RE ``n+1`` admitted, antennas 0 to 3 from the
                                         hold register and 4 to 7 from the port
=====  ================================  ===============================================

The same look-ahead covers the end of a job. When the slot that ends a job
leaves an eight-antenna job at the head of the queue, ``hold_ready_r`` rises in
cycle 1 and takes the next job's start beat, so back-to-back eight-antenna jobs
lose no slot. The pair decision has these outcomes. Every fill takes a slot, as
in 1.1.

==============================  ========================  ===========================================
Held beat                       Beat on the port          Action
==============================  ========================  ===========================================
First beat                      Half flag, no start       RE admitted with the port's handshake
First beat                      Start                     Fill RE, JOB_CUT, held beat dropped. The
                                                          start is judged next
First beat                      Neither                   Fill RE, RX_HALF, held beat dropped. The
                                                          port's beat is dropped silently later
Half flag without start, or     Not read                  Fill RE, RX_HALF, held beat dropped
TLAST
Start that cuts or skips a job  Not read                  Fill RE as for a start on the port. The
                                                          held beat stays and is judged again
Start of a two- or              Not read                  RE admitted from the hold register in its
four-antenna job                                          slot, with no handshake
==============================  ========================  ===========================================

The last two rows only happen when a start beat comes where an eight-antenna RE
was due, which is a framing error of the source or a skipped job. For example,
with an eight-antenna job cut after its RE 5 by the start of a four-antenna job,
the start beat goes into the hold register, the eight-antenna job gets its fill
RE 6 with JOB_CUT, and RE 0 of the four-antenna job is admitted from the
register in the next slot. Its latency counts from that slot, as the interface
states. A flush or reset empties the hold register.

While it expects a start, the RX receiver is in a run, in a silent drop
(``quiet``) or in neither. Both states live in ``state_r`` and follow the
decisions like the rest of it.

============  ======================================  =====================  =====================
State         Entered by                              Beat without a start   Left at
============  ======================================  =====================  =====================
Run           A beat without a start, or a start of   Counted against the    TLAST, or a start
              no queued job that is not late, while   oldest queued job's    (judged at once)
              a job is queued (RX_START)              length
Silent drop   RX_LONG, RX_HALF, a late start, a       Dropped, no error      TLAST, or a start
              flush that finds partial input                                 (judged at once)
============  ======================================  =====================  =====================

The first beat of a run loads ``run_left`` with the job's length in beats less
one, taken from the descriptor (two beats per RE at eight antennas). Later
beats count it down to zero, where it stays once the run has passed the length,
so the end of a run needs only ``run_left == 1``, a compare of a register.
A run ends its job when its TLAST falls on the beat with ``run_left == 1``, or
on its first beat for a job of one beat. That beat is taken in a fill slot at
RE 0 that waits for the usual slot conditions, as a skip's fill does, so the
next start is judged only after the fill and the jobs stay in commit order. A
run against an eight-antenna job passes every beat through the hold register
and judges it alone, one beat per three cycles, without reading the half flag.

A start of no queued job begins its run in a decision of its own, which raises
RX_START, loads the whole length and leaves the beat in front with
``run_start`` set. The next decision counts the beat as the run's first and
ignores its start flag. The tag search then never reaches the run's end or its
fill slot, and the error path costs two more cycles.

The receiver keeps one mark per tag in an ``lcw_align_tags`` instance,
``u_marks``. Reset clears the marks and a flush keeps them. Every slot decided
while no job is in progress passes the oldest queued job, and the job is marked
when that slot is carried out if it was skipped or ended by a run. A start
skips one job per decision and stays in front, on the port or in the hold
register, until it names the oldest job. The ``skipped`` bit of the state
remembers that it skipped, so the job it then starts is marked too, and the bit
leaves with the beat. A job started by a start that skipped nothing clears
every mark instead, also when its first eight-antenna RE then ends with
RX_HALF or a cut. A start of no queued job whose tag is marked is a late start.
It raises RX_START with its own tag, is dropped and clears the mark, and a
silent drop follows unless it carries TLAST. Any other start of no queued job
begins a run. For example, when job 1 (tag 7) is skipped by the start of job 2
(tag 8), a start with tag 7 or 8 that comes ahead of job 3's start is a late
start. Once job 3 has started in order, a damaged start with tag 7 begins a run
against the next queued job.
The mark read is a 256-to-1 multiplexer on the beat's tag beside the queue
search's compares. It feeds only the decision, which the ready register follows
a cycle later, and the late start's tag is registered from the beat in every
cycle and chosen behind the register.

A silent drop after RX_HALF follows the bad RE's beats. When the held first
beat is bad, it is the only beat dropped, and its TLAST means no silent drop.
When the port's beat is a bad second beat, that beat is left on the port and
is dropped as the first beat of the silent drop, which ends there if it has
TLAST. A flush recomputes ``quiet`` in each of its cycles from the state it
finds (a job or a run in progress, a silent drop, or a held beat), so the
flag set in the first cycle survives the other seven. Reset clears it.

The received vector goes to the rotation unit on ``o_adm_y`` with all eight
antennas. Antennas 4 to 7 are zero for a four-antenna RE, antennas 2 to 7 for a
two-antenna RE, and every antenna for a fill RE.

The channel receiver counts the beats of a group up to three, or five for an
eight-antenna job, and keeps the channel beats in four 256-bit registers. As in
1.1, the group is built from those registers and the beat on the port in the
decision cycle of its last beat, so the QR unit sees it in the cycle that beat
is taken. The columns are complete two cycles earlier at full rate, but
``lcw_grp_t`` carries the noise weight as well, so the whole group is handed
over at once.

Between jobs the channel receiver judges every beat against the oldest queued
job. A beat that begins a run sets ``run`` and loads the run's count of REs
left from that job's RE count. Each TLAST in the run takes one group size off
the count, as the job's own packets would. The run ends the job only when its
end mark is the TLAST that finds at most one group left, so the run's packets
match the job's groups exactly. The job then enters ``CH_ZERO`` as a skipped
job does and gets its zero groups one per decision while the output register
is free. An earlier end mark drops the run and the job keeps waiting.
CH_START is raised on the first beat of the run and never again for it, and no
packet of a run is checked for length.

A run that reaches the last group without its end mark has passed the job's
length. We then clear ``run`` and set ``quiet``, because from there a run and a
silent drop are treated alike: both are dropped through the end mark or up to a
start and raise nothing. A start of no queued job that is not late begins a new
run, with its count loaded afresh. Both counts, the continued one and the fresh
one from the descriptor, are computed from registers, and the beat's start flag
only selects between them, so the port sees no adder or compare of the count.

Runs and silent drops end at the end mark, which needs the packet framing of
the stream whatever job it belongs to. We keep two bits for it and update them
on every beat taken: ``open`` (a packet has begun and its TLAST has not come)
and ``open_end`` (the end flag of that packet's first beat). A beat with TLAST
is the end mark when it is itself a first beat with the end flag, or when
``open_end`` is set. A flush keeps both bits, so the silent drop it leaves after
a cut packet ends at that packet's TLAST when the packet began with the end
flag.

The receiver also keeps one mark for each of the 256 tags in an
``lcw_align_tags`` instance. A job is passed when a decision taken in
``CH_IDLE`` leaves it behind, and its tag's mark is written when that decision
is carried out. A start of the oldest queued job that skipped no job writes 0
and clears every other mark in the same cycle, because a source that keeps the
job order sends no earlier start after it. A skip or a run that ends the job
writes 1, because the job's own start may still come. A start that names a
later queued job stays on the input while the jobs it skipped get their zero
groups, and ``skip_start_r`` holds from that decision until the beat is taken.
When the start is judged again and names the oldest queued job, it writes 1 for
that job too and clears nothing, since its tag may be a damaged one. A start
whose tag names no queued job and whose mark is set is a late start. It raises
CH_START with its own tag rather than the oldest queued job's, is dropped,
clears the mark and sets ``quiet`` unless the start beat is itself the end
mark. Any other start of no queued job begins a run. For example, when job 0's
start carries the tag of the job before it, which started normally, the beats
of job 0 form a run that ends it with zero groups. Reset clears the marks and a
flush keeps them. The mark is read through a 256:1 multiplexer on the tag from
``i_ch_tuser``, so it only selects the registered outcome of the decision and
never reaches the ready. A queued job's tag always wins.

===================  ==========================================  ==============================
State                Set by                                      Cleared by
===================  ==========================================  ==============================
``run``              A beat without a start, or a start of no    A start, the end mark, the
                     queued job that is not late, while a job    TLAST of the last group, a
                     is queued                                   flush
``quiet``            CH_END_MISSING, a long packet of the last   The end mark, any start taken,
                     group or of a group with an early end       reset, a flush that found no
                     flag, a run past its length, a late start   partial input
                     that is not the end mark, a flush that
                     found partial input
Tag mark             A job skipped, ended by a run or started    A start of the oldest job that
                     by a start that skipped jobs                skipped none (every mark), a
                                                                 late start with the tag, reset
``skip_start_r``     A start that names a later queued job       Its beat taken, reset, a flush
===================  ==========================================  ==============================

Partial input for a flush means ``CH_RECV`` (inside a job, extra beats of a
long packet included), a run or a silent drop. ``CH_ZERO`` alone is not
partial, because the channel stream has already left that job.

In ``CH_ZERO`` the receiver takes no beat at all. A run begun there could end
the next job before the job being filled has all its zero groups, and the
groups must leave in job order, so the beats wait until the last zero group is
out or the RX side has finished the job. In well-formed traffic nothing is
lost, since the next job's start waits for the zero groups anyway. For
example, when job A of three groups has the end flag on its first packet and a
packet with the end flag but no start follows for job B of one group, A gets
its two zero groups first, and only then is the packet taken as a run that
ends B with one zero group and CH_START.

Credits depend on the job. The RX receiver computes ``job_beats()`` of each
descriptor as it is announced on ``o_alloc_valid`` and keeps it per context in
``beats_r``, which reset clears. A slot of a job of ``r`` LLR beats needs bit
``r - 1`` of ``i_credit_ok``, also for a fill RE. The receiver takes that bit
from ``{i_credit_ok, 1'b0}`` at index ``r``, so a context that has never held a
job (``r = 0``) selects the zero and gets no slot.

Context numbers are 4 bits, and only 0 to 11 name a context. Reset and flush
clear the job ring, so every ring entry names a context even before it is first
written. Where the aligner reads a context's descriptor, active bit or beat
count by its number, it reads a copy padded with zeros to 16 entries. Numbers
12 to 15 then read zero, and no read goes past the end of an array. For
example, when no job is queued after reset, the head of the ring is entry 0,
which names context 0, and its tag search matches nothing because the queue
count is zero.

The prior input (``lcw_align_apr``) keeps its own queue of the jobs with
priors, filled at commit with each job's sequence number, tag, RE count, beats
per group and LLR count. The RX side can end a job early and free its context
while the prior stream still owes the job's beats, and the copies keep a later
job in that context from taking the old job's start or changing its framing. A
job leaves the queue when the receiver starts it, when a start skips it and
when a run ends it, and the receiver then frames it from its state, so all 16
entries of the ring hold queued jobs. The head and tail pointers have five
bits, so that a full queue is told apart from an empty one. A start's tag is
compared with every entry, and the compares of the queued entries, which the
pointers give, are ORed, so no rotation by the head lies behind the port. The
receiver builds each group in place in a buffer of three groups (nine beats)
and counts it only once its last beat is in, so a flush, a reset or a discard
drops a partial group whole. Groups of jobs that the RX side has already ended
are dropped from the head, one per cycle. The RX receiver admits an RE of a job
with priors only while the buffer's head group belongs to that RE, and the
group then leaves on ``o_adm_apr`` through a delay line of three stages beside
``o_adm_y``. A group replaced by zeros sets the RE's error flag. Three groups
are what three beats per RE need with a registered ready and a registered
group-complete flag (design review P3). Note that the full-rate test also
passes with two groups, because the source there starts ahead of the RX stream,
so the third group is margin that the test does not measure. The aligner has no
clock gates.

The prior receiver works in four modes.

============  =====================================================
Mode          Work
============  =====================================================
``APR_IDLE``  Expects a start
``APR_RECV``  Takes the groups of a job into the buffer
``APR_ZERO``  Writes the zero groups that a job still owes
``APR_RUN``   Counts a run against the oldest queued prior job
============  =====================================================

A run uses the group and RE counters of a job, loaded from the oldest queued
job as its start would load them, so its end is found by the same compare of
registered counts that ends a job, and no adder sits behind the port. The job
stays queued during the run, and nothing is stored, so run beats need no
buffer room and go at the full rate. A beat of a run is handled as follows.

==============================  ==================================================
Beat                            Action
==============================  ==================================================
Start flag                      The run ends. The start waits in the hold
                                register and is judged in the next cycle
TLAST on the job's last beat    The job ends, and ``APR_ZERO`` writes its zero
                                groups with the RE count reloaded from the queue
TLAST on another beat           The run is dropped and the job stays queued
The job's last beat, no TLAST   The ``over`` bit stops the count, and the run is
                                dropped at its TLAST or at a start
==============================  ==================================================

As for a skipped job, ``APR_ZERO`` writes no zero group once the RX side has
finished the job. While zero groups are written every beat waits in the hold
register, because a beat without the start flag may begin a run against a job
that is committed meanwhile.

The queue is bounded by its 16 entries and not by the contexts, because a job
that the RX side has ended stays queued until the prior stream has passed it.
When a job with priors is committed to a full queue and no job leaves in that
cycle, the head job is evicted. It leaves the queue unpassed, and its tag gets
the quiet mark (below). At such a commit the twelve contexts leave at most
eleven queued jobs that the RX side has not ended, so the evicted job is always
one it has ended, which an assertion checks. In a cycle with such a commit
``APR_IDLE`` takes no decision, and the beat waits in the hold register to be
judged against the next head. A run whose job is evicted gets the ``over`` bit,
so it goes on to its TLAST or a start and ends no job. For example, with jobs 0
to 15 queued and jobs 0 to 7 ended on the RX side, the commit of job 16 evicts
job 0, and job 0's start is later dropped silently as a quiet start.

The RX side has ended a job when the RX job number minus the job's own is 1 to
12. The prior stream can lag by more jobs than that, for example behind many
jobs without priors, and the six-bit difference then wraps. Each queue entry
therefore has an ended bit, set in every cycle in which its age is in that
range and cleared when the entry is written at commit. The state keeps one for
the job in progress, copied from its entry when the job starts. The discard of
a job's beats and zero groups uses these bits. The buffer still drops its head
group by age, because its three groups drain within a few cycles.

Each of the 256 tags has a mark in ``lcw_align_tags``, with one bit for the
late mark and one for the quiet mark. A tag holds one mark at most.

==================================================  ==================
Event                                               Mark
==================================================  ==================
A start of the oldest job that skipped no job       Every tag cleared
A start skips the job, or a run ends it             Late
A start that skipped jobs starts the job            Late
The job is evicted from the queue                   Quiet
A late or quiet start is dropped                    Its tag cleared
==================================================  ==================

A start that skips jobs waits in the hold register while each skipped job's
zero groups are written, and is judged again after each. The ``skipped_r``
flag is set by the skip and cleared when the beat is taken or flushed. When
the start finally names the oldest job, the flag makes it mark that job late
instead of clearing the marks, because its tag may be a damaged one. A start
that cut a job or ended a run skipped nothing, so it clears the marks. For
example, with tags 5, 6 and 7 queued, a start with tag 7 marks 5 and 6 late as
it skips them and 7 as it starts, and the later starts with tags 5 and 6 are
both late.

A start that names no queued prior job is judged once no job is being
committed, because a queued tag wins over a marked one. With the late mark it
is a late start. It is dropped, the error APR_START carries its own tag, and a
silent drop follows unless it has TLAST. A quiet start is handled in the same
way but raises no error. Any other such start begins a run, and the error
carries the oldest queued job's tag. Reset clears the marks, and a flush keeps
them. For example, when a run with TLAST on the fourth beat has ended a
four-beat job with tag 0x40, the job's own start then raises APR_START with tag
0x40, and its beats are dropped through its TLAST. Once the next job has come
with its own start, which clears every mark, a start with tag 0x40 that names
no queued job begins a run instead.

Every mark write, an eviction's included, and the clear wait one cycle in
pending registers, so that the decision on the port does not enable all 256
entries. A read of the pending tag takes the pending value, and otherwise a
pending clear reads as unmarked. At most one write or clear is decided in a
cycle, because ``APR_IDLE`` takes no decision while a commit can evict, and a
run that ends its job in that cycle leaves the queue in place of an eviction.
The clear therefore lands in the cycle after any write decided before it, and
that write is cleared with the rest. For example, when a commit evicts the head
job and the held start of the next job is taken in the following cycle, the
quiet mark lands first and the clear then removes it. A dropped start also loads the run counters, which ``APR_IDLE`` does
not read, to keep the mark out of their enables.

The silent drop is the ``quiet`` bit of the state, which is not the quiet mark,
and it is only set in ``APR_IDLE``. APR_LONG, a late start and a quiet start
set it when their beat has no TLAST. TLAST ends it, and so does any start,
which is then judged. Reset clears it. A flush sets it when the receiver is in
``APR_RECV`` or ``APR_RUN``, already quiet, or holds a beat, and clears it
otherwise. For example, when the four one-beat prior groups of a job come
without the start flag and with TLAST on the fourth, the first beat raises
APR_START with the job's tag, the fourth ends the run, and ``APR_ZERO`` writes
four flagged zero groups.

Records and admission
---------------------

The aligner sends channel groups to the QR unit in order. The QR unit writes
each group's record into the store slot given by its sequence number modulo 16,
and counts the records written in ``o_rec_wr``. The rotation unit loads records
in order into its three record buffers, reading the store through the QR unit's
read port described below. It counts loaded records in ``o_rec_loaded`` and
released ones in ``o_rec_rd``. The QR unit takes a new group only when the
groups it holds and those written but not released are fewer than 16. Its
``o_grp_ready`` may be high in a flush cycle, but neither side counts a transfer
then, because the flush clears both.

A record is ``lcw_rec_t`` padded with zeros at its top to three 512-bit
words. Word ``w`` is bits ``[512w +: 512]`` of the padded record, and its store
address is the record slot in the upper four bits and ``w`` in the lower two,
so word address 3 of a slot is never used.

The store has a single port, and a record write can't wait, so the reads must
keep out of the write cycles. A record's three words are written in the three
cycles after the last projection block finishes it. That block flags its finish
a cycle early, which lets the QR unit know every write cycle two cycles ahead
and raise ``o_st_free`` from a register in each cycle whose next cycle has no
write. The rotation unit decides a read in a cycle in which ``st_free`` is high
and sends it from its request registers in the next cycle. The QR unit never
refuses a read. Both sides drive the port from registers, and no path crosses
both units in one cycle.

=================  ========  ===============================================
Signal             From      Meaning
=================  ========  ===============================================
``st_free``        QR        No store write in the next cycle
``st_rd_en``       rotation  Read in this cycle, allowed only when
                             ``st_free`` was high in the cycle before
``st_rd_addr``     rotation  Record slot (4 bits) and word (2 bits, 0 to 2)
``st_rd_valid``    QR        Read data valid, two cycles after ``st_rd_en``
``st_rd_data``     QR        One 512-bit store word
=================  ========  ===============================================

The QR unit counts a record in ``o_rec_wr`` 106 cycles after it took the
group, at every antenna count. The last projection block finishes the record in
cycle 102 after the take and its words are written in cycles 103 to 105.

For example, when the last block finishes a record in cycle 100, the record is
written in cycles 101 to 103 and ``st_free`` is low in cycles 100 to 102. A
read decided in cycle 103 goes out in cycle 104, and its word returns in cycle
106. A record counts as loaded when the read of its last word is decided. Its
words are in the buffer four cycles later, and an RE admitted on that count
reaches the rotation tap five cycles later at the earliest.

The port moves one word per cycle, so the rotation unit loads at most one
record every three cycles. Groups of two or more REs use a record every six
cycles or more, and the buffers run ahead of them. Groups of one RE use a
record in every slot, and the loads just keep up with them. The read of the
record three groups ahead can be decided from the cycle after the release
(handshake plus 5), its last word two cycles later and the handshake of its RE
two cycles after that, which is handshake plus 9, exactly three slots on. A run
of groups of one RE therefore goes at one RE per slot while the QR unit does
not write, and every record write that falls into the run holds the reads for
three cycles and costs it one slot. When the two groups before a record's
group hold three REs or more between them, its load has at least three cycles
to spare, which covers one write (see the interface's full-rate conditions).

A record is released in the cycle after the rotation tap of its group's last
RE, which is that RE's handshake plus 4. The buffer is free, and ``o_rec_rd``
counts the release, from the cycle after that (handshake plus 5), which is the
first cycle in which a read of the next record into that buffer can be
decided. For example, when the last RE of a group is taken in cycle 200, its
rotation tap is in 203, the record is released in 204, and ``o_rec_rd`` shows
it in 205.

The aligner admits an RE only when its group's record is loaded, the job's
context is active and the job's bit of ``i_credit_ok`` is set. The slot record
carries the record's sequence number and marks the group's last RE, after which
the rotation unit releases the record. A record that no RE will use is released
by ``o_rec_skip``, which reaches the rotation unit in order with the slots.

Rotation unit
-------------

The rotation unit computes ``S_k = sum of conj(q_k[a]) y[a]`` over eight
antennas for every RE on 44 multipliers, in four banks of one antenna pair
each. A bank does the 32 real products of its pair (four positions, four terms
per antenna) on 11 multipliers over the three cycles after the tap, so a new RE
can start in every slot. A two- or four-antenna RE runs through the same
stages, and the banks it does not use enter the tree as zero. Each part of the
rounded result is then clamped to the bound ``B_k`` of its position, which
depends only on the record and is computed once per record as it is loaded.
Stages count from the rotation tap, which is the RE's handshake plus 3.

===== =====================================================================
Stage Work
===== =====================================================================
0     record lookup in the buffers, operand copies, phase 0 multiplier
      inputs
1-3   multiplies of phases 0, 1 and 2
4     first sums, one per antenna, position and part (33 bits)
5     second level, one per bank, with unused banks cleared (34 bits)
6     third level (35 bits), bound taken from the slot's buffer
7     fourth level, the exact ``S`` (36 bits)
8     arithmetic shift of ``4 S`` by ``g - 1`` (so a group shift of 1
      doubles ``S``), the compares with the 23-bit saturation limits and
      with the bound, the last bit shifted out, and the choice of the value
      to round
9     add of the last bit, then the sideband (SFBC swap, zeros for fill REs
      and positions at or above the rank, the record's PED shift)
10    ``o_sb`` valid
===== =====================================================================

The priors run beside the rotation in ``lcw_rot_apr``, from the same tap.
The prior group, the job's mode, rank, wanted layer and modulations, the
record's layer map and the weight ``(Y, u)`` are copied at the tap (stage 0).
In stage 3 each position picks its layer's window of the group, as the layer
map and the layers' bit counts place it, and forms magnitude, sign and the
non-zero flag of each bit. Fourteen 7x16 multipliers then convert the 40
magnitudes over the three cycles of the slot (operands in stages 4 to 6,
products in 5 to 7, rounding by ``u`` in 6 to 8), and ``o_apr`` loads in stage
9, beside ``o_sb``. An ungated flag forces ``o_apr`` to zero for REs without
priors and fill REs, and every prior register sits behind one of six gates
that open only for REs of prior jobs.

The fourth level took the stage that held the rounding add in 1.1. We now
round with the last bit shifted out, as Stage timing describes, and add it in
stage 9 as a 22-bit increment in front of the sideband mux. For example
``S = 14`` with ``g = 3`` shifts to 3 with a last bit of 1 and gives 4, which
is ``floor((14 + 2) / 4)``.

The saturation and the clamp are decided in stage 8 from the shifted value
``v`` and the last bit ``c``, whose sum is the rounded value. It lies above
``B`` when ``v > B``, or ``v = B`` and ``c = 1``. It lies below ``-B`` when
``v < ~B``, or ``v = ~B`` and ``c = 0``, because ``~B = -B - 1``. Stage 8 then
registers the value to add and the bit to add to it:

=============================================  ==============================
Case                                           Value and bit
=============================================  ==============================
``v >= Z_MAX`` or above ``B``                  ``min(B, Z_MAX)`` and 0
``v < Z_MIN`` or below ``-B``, ``B >= 2^21``   ``Z_MIN`` and 0
``v < Z_MIN`` or below ``-B``, ``B < 2^21``    ``~B`` and 1
otherwise                                      ``v`` and ``c``
=============================================  ==============================

The low bound therefore needs no negation, because the add in stage 9 turns
``~B`` into ``-B``, and the add never overflows. For example, with ``B = 100``
and ``g = 3``, ``S = -403`` shifts to ``v = -101`` with ``c = 0``. That is
``~B``, so the part becomes -100, where the rounding alone gives -101.

The record buffers compute the bound from the first store word of a record,
which holds R, the modulations and the context tag. The mode and rank come from
the record's context. A part ``x`` of ``R(k,j)`` gives ``|x| (P_j - 1)`` in one
subtract, ``(x << s) - x`` or ``x - (x << s)`` by the sign of ``x``, with
``P_j = 2^s``, and ``R(k,k) P_k`` is a shift. A part counts only for a pair
below the rank, or for the pairs (0,1) and (2,3) in SFBC mode, and is zero
otherwise. Position 0 has the most terms, its diagonal term and both parts of
three pairs, and three adder levels sum them into a bound of at most 23 bits.

=====  ============================================================
Cycle  Bound pipeline
=====  ============================================================
t      first word taken into its buffer
t+1    the terms of every position, from the buffer's copy
t+2    first level
t+3    second level
t+4    third level, written into the buffer that took the word
=====  ============================================================

The terms start from the buffer's copy because the store's read data is a unit
input, which the constraints let arrive 1000 ps into the cycle. The one-hot
handle of the buffer travels with the sums because the loads have moved on by
``t+4``.

The bound is visible from ``t+5``. The record's last word is taken in ``t+2``
at the earliest, and its first RE reaches the tap two cycles after that, in
``t+4``, so the bound can be a cycle late for the tap. Each slot therefore
carries the one-hot handle of its buffer and takes the bound at stage 6, at
least five cycles after the bound is visible. The buffer still holds it then,
even for the last RE of a group. The release in the cycle after that RE's tap
lets the next record's first word in four cycles later at the earliest
(``tap + 5``), and that record's bound replaces the old one at the end of
``tap + 9``. A record write of the QR unit that holds the reads only delays the
later words, and the record format and the read port are the same at every
antenna count, so these margins hold for back-to-back groups of one RE and for
eight antennas alike. An assertion checks at stage 6 that the bound is that
of the slot's own record, and another that every part of ``o_sb.z`` lies
within its bound (zero for a fill RE).

Contexts and credits
--------------------

The controller copies a committed descriptor into the lowest free one of twelve
contexts and announces it on ``o_alloc_valid``/``o_alloc_ctx``, in commit
order. A context is retired when the packer writes its job's last group into
the output buffer. A context tag is 4 bits (``CTX_W``), and every unit reads a
context's fields by the tag of its record or sideband, so tags 12 to 15 never
name a context. The controller reads by tag only through a decode over its
contexts (the beats of an admitted record, the tag of a retired job and the
active bit that a retirement clears), so a tag of 12 to 15 reads as an empty
context instead of past the end of an array. Such a tag in an allocation, an
admission or a retirement fails ``a_context_tag_range``. Only an idle slot or
an idle group input can carry such a tag downstream, and the units from the QR
unit to the packer then read a descriptor of zeros. Each of them asserts that
a valid slot or group carries a tag below 12. The contexts-in-use count
``o_ctx_used`` runs from 0 to 12 on ``CTX_CNT_W`` (4) bits and is read in
STATUS[7:4].

The number of contexts is the ``CONTEXTS`` parameter of ``lcw_ctrl``, which
defaults to ``CTX_N``. The ports keep their ``CTX_N`` width, and contexts from
``CONTEXTS`` up read as empty and inactive there, so the controller's proof can
run at three contexts with the block's tags.

The aligner keeps the committed jobs in a ring of 16 entries (``RING_N``, the
tag's whole range), indexed by the low four bits of a six-bit job sequence
number, so the ring wraps without a modulo-12 count. At most 13 jobs are
queued in it at once (``CTX_N + 1``, a job whose context has just been retired
while the channel side still owes its end), which leaves three entries unused.
The controller holds 64 credits, one per output buffer entry. Admission takes
one, and the packer returns one when a group's last beat leaves. The credits
are reloaded from the packer's free count in every flush cycle, and the count
loaded in the last one is kept.

The controller also keeps the lag count of the interface's output schedule.
The packer reports refused beats on ``o_llr_stall``, a register that is high
in cycle ``c + 1`` for every cycle ``c`` with ``o_llr_tvalid`` high and
``i_llr_tready`` low. Reset clears it and a flush does not. It reaches
``lcw_ctrl.i_llr_stall`` through the top's net ``llr_stall``. The controller
adds 1 for each reported cycle. In the cycle in which a slot's admission record
arrives, it takes off the slot's free beat cycles, never going below 0: 3 for
an empty record and ``3 - r`` for an RE of ``r`` beats, a fill RE included. It
finds that cycle by the slot phase counted from reset, which assumes that
admission records arrive in a fixed phase of that grid (``a_admission_grid``).
Reset and every flush cycle clear the count.

We take ``r`` from ``lcw_pkg::job_beats()`` once, when the descriptor is
copied into a context, and keep it in a two-bit register per context
(``ctx_beats_r``). The slot update then reads two bits picked by the record's
context instead of a function of the whole descriptor. ``o_credit_ok`` has one
bit per beat count, and bit ``r - 1`` is high while a credit is free and the
count is at most ``3 - r``. The aligner reads the bit of its own job's beat
count. A three-beat job therefore keeps the 1.1 behaviour. It is admitted only
at a count of 0, and its slots take nothing off.

After each slot's update the count is at most 3 (``a_lag_slot_bound``). An RE
of ``r`` beats is admitted from a count of at most ``3 - r``, at most three
refused beats are counted before its slot's update, and that update takes
``3 - r`` off. An empty slot takes off as much as its three cycles can add.
Two more refused beats can come before the next update, so the count is 3 bits
wide and never exceeds 5 (``a_lag_bound``).

For example, take a rank-1 QPSK job (one beat per group) admitted in every
slot, with one beat refused. The refused beat adds 1, which leaves bit 0 high,
so the aligner goes on admitting an RE in every slot. The next slot's update
takes 2 off and the count is back at 0, because a free cycle of the stream has
taken up the refused one. A three-beat job under the same refusal loses one
slot, since bit 2 stays low until an empty slot takes the count back to 0.

The report and ``o_credit_ok`` are both registers. A beat refused in cycle
``s`` shows on ``o_llr_stall`` in ``s + 1`` and reaches the lag count and
``o_credit_ok`` in ``s + 2``. The aligner decides a handshake in the last
cycle of the slot before it, so the refusal counts for handshakes in ``s + 3``
and later. An RE taken in those cycles leaves at ``LAT`` if ``i_llr_tready``
stays high, and one taken earlier may leave late.

The packer's ``o_credit_return`` is formed from ``i_llr_tready`` and the
packer's registers, without the reset. It can be unknown in reset cycles
before the first clock edge, and the controller ignores it in reset.

The descriptor handoff is a valid/ready pair in which both sides are registers.
The register unit drives ``o_desc_valid`` (its pending flag) and the
controller drives ``o_desc_ready``, which is high when a context will be free in
that cycle. We don't send the transfer across. Each unit forms it from the same
three registers, as valid and ready high and the flush line low, so the copy
happens in the same cycle as when the controller decided it alone.

While all twelve contexts hold jobs, ``o_desc_ready`` is low and a committed
descriptor stays in the shadow with SHADOW_PENDING set. For example, take
twelve jobs in flight and a commit pending. The packer writes a job's last
group in cycle ``t``, which clears that context's active bit, so
``o_desc_ready`` rises in ``t + 1`` and the descriptor is copied into the freed
context in ``t + 1``. JOB_DONE and SHADOW_FREE are set at the end of that cycle,
and the allocation is announced in ``t + 2``. A commit that takes effect in
cycle ``t`` itself is copied in ``t + 1`` as well, because the pending flag and
the ready both rise there.

The register unit also owns the flush. It decodes the FLUSH write at the port
in the cycle of its last handshake and drives ``o_flush`` from a register for
the 8 cycles after it, straight to the controller, the aligner, the QR and
rotation units, the LLR unit and the packer.

Because every controller output is a register, the first flush cycle still
shows the contexts, ``o_ctx_active`` and ``o_alloc_valid`` from before the
flush, including a copy made in the FLUSH write's own cycle. Every receiver
gives ``i_flush`` priority over them. For the same reason the packer's
``o_grp_written`` and its context and last-group fields come from registers set
a cycle ahead of the buffer write, and they are not masked in the first flush
cycle or in reset. The controller masks them with the flush itself. The packer's
``o_buf_free`` is a register as well and leaves out a credit returned in the
same cycle, so during a flush the controller reloads ``i_buf_free +
i_credit_return``.

The packer loads the head of its output queue at the end of a cycle, before it
can see a FLUSH write taken in that cycle. A beat first presented in the FLUSH
write's own cycle or in the flush's first cycle is therefore on the bus when the
flush starts, and it stays until taken like any earlier beat. Later in the flush
nothing new is presented, and no group that entered the packer in or before a
flush cycle is written to the buffer (``a_no_write_from_flush``).
For example, with the FLUSH write taken in cycle 419, a group whose beat appears
in 419 or 420 leaves after the flush, and one due in 421 is dropped.

Output buffer
-------------

The packer writes each RE's LLR group, in transmitted layer order, as one
320-bit word (``OUTBUF_W``) of the 64-entry output buffer, with the entry's own
tags. ``lcw_ram_1r1w`` holds the word in five 64-bit register-file columns.
The reader sends it as one, two or three beats, timed so that the last beat
leaves ``LAT`` cycles after the RE's handshake.

A group of ``r`` beats is written ``4 - r`` cycles after the packer input, in
cycle 132 after the RX handshake for three beats, 133 for two and 134 for one,
and ``o_grp_written`` is high in the write cycle. Its first beat therefore
appears at ``LAT - r + 1`` and never earlier. Bytes that hold no LLR read
zero. This includes bytes 8 to 15 of the third beat of a 40-LLR group, which
lie past the end of the word.

With 40-LLR groups in every slot the beats of consecutive REs run back to
back, and no cycle is left to catch up after a stall. The controller's lag
count holds admission back instead.

Unit boundaries
---------------

The block is laid out unit by unit, with the one constraint file for all of
them. For those layouts to fit together, an output of a unit that feeds
another unit must come straight from a register, with only buffers after it.
Outputs to the block's own ports may keep logic. The aligner's ``o_rx_tready``
and ``o_ch_tready`` are such outputs. Each is a register gated with the flush
and the reset (``o_rx_tready`` the OR of two, the decided take and
``hold_ready_r``), because a register can still be set in the first flush cycle
and no input may take a beat then. One output breaks the rule.

.. list-table::
   :header-rows: 1
   :widths: 24 40 36

   * - Output
     - Why
     - Budget
   * - ``lcw_pack.o_credit_return`` to ``lcw_ctrl.i_credit_return``
     - The credit comes back in the cycle in which the group's last beat is
       taken, and ``i_llr_tready`` decides that. A register would return it a
       cycle late and could hold an admission back by a slot while a buffer
       entry is free.
     - The packer has from 1000 ps (``i_llr_tready``) to 1250 ps, the wire
       between the two units 150 ps, and the input arrives at the controller
       at 1400 ps, which leaves 1100 ps for the credit count and its zero
       compare.

``syn/lcw_top_mimo.sdc`` gives both ports these budgets.

``make boundary`` synthesizes each unit alone and fails on an output to another
unit that has a cell other than a buffer or an inverter between its register
and the port, unless the table above lists it. The check reads the table from
this page, so a new exception needs a row here with its reason.

SFBC pairs
----------

The LLR unit holds the even RE of an SFBC pair until the odd RE arrives and
then detects both. Every mode carries the same one-slot delay in the LLR unit,
so the even RE's group leaves in the odd RE's output slot and the odd RE's one
slot later. The LLR unit passes its own copy of the slot record to the packer
with each group.

Clock gating
------------

The search path runs a fixed schedule whatever the job, so a candidate lane or
a tree position that an RE does not use would still clock its registers. We
switch those registers off per RE instead, and leave every valid line, pointer
and control register on the free-running clock. The prior path (conversion
multipliers, prior sideband registers and penalty adders) has gates of its own
that open only for REs of jobs with priors, so a job without priors pays no
clock power for it. Gating never moves a cycle of the
schedule, and every output is the same as without it.

Every gate is an ``lcw_clock_gate``. Its ``i_test_en`` pin comes straight from
the top's ``i_test_en`` input, which holds every gate open for scan test and
feeds no logic of its own. Only data registers sit behind a gate. A gate's
enable is high in a cycle when the registers behind it must load at the end of
that cycle. Except where the table says otherwise, an enable is a register
output. The first stage of a pipeline takes a run bit registered one cycle
ahead, and every later stage takes the run line of the stage before it. The rule
below is written once, as functions of ``rtl/lcw_gate_pkg.sv``, which the search
stages and the counter-hypothesis unit call.

No output may depend on a closed gate to keep a value, because ``i_test_en``
high opens every gate in every cycle. Most gated registers are pipeline stages that
are read only in the cycle after they load, and their readers take them only
together with that stage's run or valid line, which is on the free-running
clock. Two groups are loaded once per slot and read in all three phases:

* the last stage of the top stage's ranking and slot map (``top_search``,
  stage 5), read by the lane choice in cycles 23 to 25,
* the slot values of a lower stage (``lower_slot``), read by the first stage
  of the lane pipelines in cycles ``OFS_K + 1`` to ``OFS_K + 3``.

Their registers also have a load enable behind the gate (the ranking's load
strobe and the tap's valid), so with the gate held open they keep the slot's
values until the next slot. Without it, a lower stage's slot values would
reload between taps from the empty slot record, whose context field is 0. The
candidates of phases 1 and 2 would then be sliced at context 0's position
instead of their own. For example a multi-user rank-3 job with an L total of
20 would get wrong LLRs while context 0 holds a rank-1 job. Jobs with an L total
of 8 or less use phase 0 only and are not affected.

A lower stage's shared products (``lower_rprod``) are read in all three phases
too, but they need no load enable. Every register there is a plain pipeline
stage behind the slot's R, which holds until the next tap, and a new R reaches
the products just as the next slot reads them. The outputs are therefore the
same with the gates held open.

The rotation unit's antenna gates (``rot_ant_hi`` and ``rot_ant_mid``) stay
closed for the antennas a group does not use, so their registers keep the
values of the last RE that used them. The record's ``ant2`` and ``ant8`` bits
travel with the RE on the unit's valid line, which is not gated, and clear the
unused antennas' first sums where they enter the second adder level. The
rotated vector therefore never reads a register behind a closed gate, and it
is the same with ``i_test_en`` high. The operand copies behind ``*_in_gate``
also keep their load enable (the tap's valid), because they are read in all
three multiply phases and must not reload while the gate is held open.

The QR unit's row gates (``qr_row_hi`` and ``qr_row_mid``) work the same way
per channel group. The group's ``ant2`` and ``ant8`` bits are copied from its
job context when the group is taken and travel in the group state, which every
block holds on the free clock. Each block clears a gated row's value wherever
it enters a sum, a rounding or the Q column, so a row left over from an earlier
group never reaches the norms, R, Q or the group shift, with ``i_test_en`` high
or low. The rows of a two- or four-antenna group read as zero, as in release
1.1.

The rule
~~~~~~~~

Everything an RE's gates do follows from its own job context and its group's
ordering. For an RE of rank ``r`` (``rank_m1 + 1``) let

* ``S``, the RE searches: the mode is not SFBC and ``r >= 2``. Rank-1 and SFBC
  REs use no search gate at all, only the LLR unit's combining gates.
* ``m_t``, the top modulation: the modulation at position ``r - 1`` in the
  group's record (``mods[r-1]`` of the sideband), which the ordering decides.
* ``N``, the candidate count: the sum of the job's L vector for ``m_t``, between
  1 and 24.
* ``on(p, l)``, lane ``l`` carries a candidate in phase ``p``: ``S`` and
  ``8p + l < N``. This is the top modulation's slot map, slot ``i`` on lane
  ``i mod 8`` in phase ``floor(i / 8)``. ``n_l`` is the number of phases in
  which lane ``l`` is on, so the ``n_l`` of all eight lanes add up to ``N``.
* ``A_k``, lower stage ``k`` (1 to 3) has a tree position: ``S`` and
  ``r - 1 >= k``. Its position is ``r - 1 - k``. A 2x2 job (rank 2) uses lower
  stage 1 only, and stages 2 and 3 stay idle.
* ``sent[k][b]``, bit ``b`` of position ``k`` is sent: ``S``, ``b`` below the
  bit count of ``mods[k]``, and ``k <= r - 1`` in single-user mode or
  ``k = r - 1`` in multi-user mode. Flip lane ``f`` of a position carries bit
  ``f``, and ``b`` and ``f`` run over 0 to 9. ``B_k`` is the number of sent
  bits at position ``k``.
* ``P``, the RE's job has priors (``DESC_CFG.APR``, ``apr`` of
  ``lcw_desc_t``). ``P`` holds for the fill REs of such a job as well, because
  the gates read the job context, not the prior stream.
* ``Z_k``, position ``k`` has a non-zero converted prior: ``P`` and at least
  one of the position's converted magnitudes (``lcw_apr_t``) is not zero. A
  fill RE converts zero priors, so ``Z_k`` is false for it.
* ``F``, the RE is a fill RE.

The penalty stages of a lane pipeline open on ``Z_k`` of the position that the
pipeline slices, because their enable is the run line and a non-zero prior
input. Every other prior gate follows ``P`` alone, so an RE of a prior job
opens it even where all its prior bytes are zero. The unit that drives a lane
pipeline gives it zero priors for an RE without priors, and an ungated flag
forces those penalties to zero where they are added.

The rotation unit's gates follow the antenna count of the RE's group, which
it reads from the record at the rotation tap. They apply to every RE that
reaches the tap, fill REs included, in every mode and at every rank:

* ``E``, the group has eight antennas (``ant8`` of the record).
* ``M``, the group does not have two antennas (``ant2`` of the record is
  clear), so antennas 2 and 3 are in use.

The QR unit's gates read the same two bits, from the context of the group
when the QR unit takes it, and apply to every group in every mode.

A stage or lane without work passes its data on as follows, and the
assertions of each unit check these values:

* A lane that carries no candidate leaves the top stage and every lower stage
  with all fields zero (valid, symbols and metric).
* A lower stage without a tree position passes every candidate unchanged,
  ``LAT_LOWER`` cycles later.
* An ``lcw_lane_pos`` pipeline gives zero on ``o_e``, ``o_sym`` and ``o_ped`` in
  every cycle in which it does not deliver a candidate.
* A flip lane without a sent bit gives zero on ``o_sym`` and ``o_metric``.

Gates
~~~~~

Paths are below ``lcw_top_mimo``. ``K`` is 1, 2 or 3, ``l`` runs over 0 to 7
and ``f`` over 0 to 9, and ``OFS_K`` is 27, 39 or 51 for ``u_lower1`` to
``u_lower3``.

.. list-table::
   :header-rows: 1
   :widths: 12 34 6 24 24

   * - Group
     - Instances
     - Count
     - Registers behind the gate
     - Enable
   * - top_search
     - ``u_top.g_search[s].u_gate``, ``s`` = 1 to 5
     - 5
     - stage ``s`` of the rank unit and of the slot map
     - search line of the slot values
   * - top_lane
     - ``u_top.g_lane[l].u_choose_gate``, ``.u_square_gate``, ``.u_out_gate``
     - 24
     - the lane's chosen symbol and distance, its squares, its output
       symbols and metric
     - the lane's run bit, then its valid line
   * - lower_slot
     - ``u_lowerK.u_slot_gate``
     - 3
     - the slot's observation, R diagonal, R row and modulation
     - tap valid and ``A_K``, formed from the tap in the same cycle
   * - lower_rprod
     - ``u_lowerK.u_rmul_gate``, ``u_lowerK.u_odd_gate``
     - 6
     - ``u_rmul_gate``: ``rmul_in_r`` (R a cycle after the slot registers)
       and both stages of ``u_rmul``. ``u_odd_gate``: ``odd_r`` (the odd
       products a cycle later)
     - ``rmul_open_r`` for ``u_rmul_gate``, ``act_r[4]`` for ``u_odd_gate``
   * - lower_in
     - ``u_lowerK.g_lane[l].u_in_gate``
     - 24
     - the lane's input symbols and metric
     - the input lane's valid
   * - lower_pos
     - ``u_lowerK.g_lane[l].u_lane_pos.g_stage[s].u_gate``, ``s`` = 1 to 8
     - 192
     - stage ``s`` of the lane's ``lcw_lane_pos``
     - the lane's run bit (valid and ``A_K``), then the pipeline's run line
   * - lower_wait
     - ``u_lowerK.g_lane[l].g_wait[s].u_gate``, ``s`` = 1 to 10
     - 240
     - the candidate waiting beside the pipeline (``s`` = 1 to 8), the
       updated candidate (9) and the padding (10)
     - the valid of the stage before
   * - chyp_obs
     - ``u_chyp.u_m_obs.g_stage[s].u_gate``, ``s`` = 1 to 8
     - 8
     - stage ``s`` of the pipeline that forms M's cancelled observations
     - run bit, then the pipeline's run line
   * - chyp_flip_shared
     - ``u_chyp.u_flip_top.g_stage[s].u_gate`` and
       ``u_chyp.u_flip_low.g_stage[s].u_gate``, ``s`` = 1 to 7
     - 14
     - the flip block's differences, M's distance chain and the metric above
     - run bit, then the block's run line
   * - chyp_flip_lane
     - ``u_chyp.u_flip_top.g_flip[f].g_stage[s].u_gate`` and the same in
       ``u_flip_low``, ``s`` = 2 to 7
     - 120
     - stage ``s`` of flip lane ``f``: nearest values, distance, PED, partial
       and full metric and the flipped value
     - the position's sent bit ``f``, then the block's sent line
   * - chyp_redetect_a
     - ``u_chyp.u_redetect.g_lane[f].u_a.g_stage[s].u_gate``, ``s`` = 1 to 8
     - 80
     - stage ``s`` of bank A's pipeline ``f``
     - run bit of the pass, then the pipeline's run line
   * - chyp_redetect_b
     - ``u_chyp.u_redetect.g_lane[f].u_b.g_stage[s].u_gate``, ``s`` = 1 to 8
     - 80
     - stage ``s`` of bank B's pipeline ``f``
     - run bit of the pass, then the pipeline's run line
   * - llr_comb
     - ``u_llr.g_comb[s].u_gate``, ``s`` = 1 to 8
     - 8
     - stage ``s`` of the rank-1 and SFBC combining datapath
       (``lcw_llr_comb``, its minimum trees included)
     - the combining input, registered from the early tap, then the
       combining run line
   * - llr_comb_scale
     - ``u_llr.g_comb_scale[s].u_gate``, ``s`` = 1 and 2
     - 2
     - register stage ``s`` of the combining path's scaler
     - the scaler's run line
   * - llr_search_scale
     - ``u_llr.g_search_scale[s].u_gate``, ``s`` = 1 and 2
     - 2
     - register stage ``s`` of the search path's scaler
     - the scaler's run line
   * - rot_ant_hi
     - ``u_rot.u_hi_in_gate``, ``u_rot.u_hi_prod_gate``,
       ``u_rot.u_hi_sum_gate``
     - 3
     - ``u_hi_in_gate``: the copies of Q and y for antennas 4 to 7 taken at
       the tap and the inputs of their 22 multipliers. ``u_hi_prod_gate``:
       their products. ``u_hi_sum_gate``: the first sums of antennas 4 to 7
       (one per antenna, position and part)
     - the tap's valid and ``E``, formed from the tap in the same cycle, then
       the valid line with ``E`` in stages 1 and 2 (``u_hi_in_gate``), 1 to
       3 (``u_hi_prod_gate``) and 4 (``u_hi_sum_gate``)
   * - rot_ant_mid
     - ``u_rot.u_mid_in_gate``, ``u_rot.u_mid_prod_gate``,
       ``u_rot.u_mid_sum_gate``
     - 3
     - the same registers for antennas 2 and 3 and their 11 multipliers
     - as ``rot_ant_hi``, with ``M`` in place of ``E``
   * - qr_row_hi
     - ``u_qr.u_scale.u_hi_prod_gate``, ``u_qr.u_scale.u_hi_sum_gate``,
       ``u_qr.g_step[k].u_proj.u_hi_prod_gate`` and
       ``u_qr.g_step[k].u_proj.u_hi_sum_gate``, ``k`` = 0 to 3
     - 10
     - ``u_hi_prod_gate``: the products of antennas 4 to 7 (``prod_r``) and,
       in ``u_scale``, their scaled parts A' (``aprime_r``).
       ``u_hi_sum_gate``: the per-antenna first sums of antennas 4 to 7
       (``level1_r``) and their four-antenna sum (``level2_r`` upper half)
     - ``E`` and the block's bank schedule, registered a cycle ahead
       (``hi_prod_open_r``, ``hi_sum_open_r``)
   * - qr_row_mid
     - ``u_mid_prod_gate`` and ``u_mid_sum_gate`` at the same places as in
       ``qr_row_hi``
     - 10
     - the products and A' of antennas 2 and 3, and their first sums
     - ``M`` and the bank schedule (``mid_prod_open_r``, ``mid_sum_open_r``)
   * - rot_apr
     - ``u_rot.u_apr.u_in_gate``, ``.u_map_gate``, ``.u_oper_gate``,
       ``.u_prod_gate``, ``.u_pen_gate``, ``.u_out_gate``
     - 6
     - ``u_in_gate``: the copies taken at the tap (``grp_r``, ``mode_r``,
       ``rank_m1_r``, ``wanted_r``, ``mods_r``, ``first_r``, ``layer_r``,
       ``wy_r``, ``wsh_r``). ``u_map_gate``: the per-position windows
       (``map_*``). ``u_oper_gate``: the multiplier operands.
       ``u_prod_gate``: ``prod_r``, ``prod_neg_r``, ``prod_nz_r``,
       ``prod_wsh_r``. ``u_pen_gate``: ``pen_r``, ``pen_neg_r``, ``pen_nz_r``.
       ``u_out_gate``: ``out_r``
     - the tap's valid and ``P``, then the unit's valid line with ``P``
   * - top_pri
     - ``u_top.g_pri_entry[e].u_gate``, ``e`` = 0 to 3, and
       ``u_top.u_pri_hold_gate``
     - 5
     - ``pri_r`` of entry ``e`` of the prior store, and ``pri_hold_r``
     - tap valid, the write pointer at ``e``, ``S`` and ``P``. The hold takes
       the written entry's flag
   * - top_pen
     - ``u_top.g_lane[l].u_pen_gate``
     - 8
     - ``pen_r``, the penalty of the lane's chosen symbols
     - the lane's choice valid and ``P``
   * - top_apr_out
     - ``u_top.u_apr_out_gate``
     - 1
     - ``apr_out_r``, the RE's priors at the stage output
     - ``P`` of the sideband entry read for the output
   * - sb_apr
     - ``u_top.u_sb_store.g_apr_entry[e].u_gate``,
       ``u_lowerK.u_sb_store.g_apr_entry[e].u_gate``, ``e`` = 0 to 3, and
       ``u_top.u_sb_store.u_read_gate``, ``u_lowerK.u_sb_store.u_read_gate``
     - 20
     - ``apr_r`` of entry ``e`` of the sideband store, and ``read_apr_r``
     - tap valid, the write pointer at ``e`` and ``P``. The read gate takes
       the read entry's flag
   * - lower_pri
     - ``u_lowerK.g_pri_copy[c].u_gate``, ``c`` = 0 to 2
     - 9
     - ``copy_r`` of copy ``c``
     - tap valid, ``A_K`` and ``P``, formed from the tap in the same cycle,
       then the copy before
   * - lower_pen
     - ``u_lowerK.g_lane[l].u_lane_pos.g_pen_stage[s].u_gate``, ``s`` = 5 to
       7
     - 72
     - ``neg_r5`` and ``pen_r5`` (5), ``pen_dim_r6`` (6), ``pen_sum_r7`` (7)
     - ``run_r[4]`` and a non-zero ``i_pen``, then the penalty stage before
   * - chyp_obs_pen
     - ``u_chyp.u_m_obs.g_pen_stage[s].u_gate``, ``s`` = 5 to 7
     - 3
     - as ``lower_pen``
     - as ``lower_pen``. ``u_m_obs`` gets zero priors, so these never open
   * - chyp_flip_prior
     - ``u_chyp.u_flip_top.g_prior_stage[s].u_gate`` and the same in
       ``u_flip_low``, ``s`` = 2 to 4
     - 6
     - stage ``s`` of the block's registers for the second flip value
     - the block's run line and ``P``
   * - chyp_flip_lane_prior
     - ``u_chyp.u_flip_top.g_flip[f].g_prior_stage[s].u_gate`` and the same
       in ``u_flip_low``, ``s`` = 2 to 6
     - 100
     - stage ``s`` of flip lane ``f`` for the second flip value: label match,
       distance, square, penalty and cost
     - the lane's sent line and ``P``
   * - chyp_redetect_a_pen
     - ``u_chyp.u_redetect.g_lane[f].u_a.g_pen_stage[s].u_gate``, ``s`` = 5
       to 7
     - 30
     - as ``lower_pen``
     - as ``lower_pen``
   * - chyp_redetect_b_pen
     - ``u_chyp.u_redetect.g_lane[f].u_b.g_pen_stage[s].u_gate``, ``s`` = 5
       to 7
     - 30
     - as ``lower_pen``
     - as ``lower_pen``
   * - chyp_pass_prior
     - ``u_chyp.u_a_prior_gate``, ``u_chyp.u_b_prior_gate``
     - 2
     - ``a_prior_r`` and ``b_prior_r``, the priors of the position that a
       redetection pass slices
     - ``P`` and a sent bit of the pass's flipped position
   * - chyp_apr_line
     - ``u_chyp.g_apr_line[m].u_gate``, ``m`` = 0 to 11
     - 12
     - ``apr_q`` of line ``m``, the priors beside the unit's valid line
     - the valid line's RE and ``P``
   * - chyp_apr_delay
     - ``u_chyp.u_apr.g_line[m].u_gate``, ``m`` = 0 to 6
     - 7
     - ``apr_q`` of line ``m`` of ``lcw_chyp_apr_delay``
     - the RE on the line and ``P``
   * - llr_apr
     - ``u_llr.u_apr_gate``, ``u_llr.u_store_apr_gate``,
       ``u_llr.u_prior.u_prior_a_gate``, ``.u_pen_odd_gate``,
       ``.u_prior_b_gate``, ``.u_pen_even_gate`` and
       ``u_llr.u_search.u_search_prior_gate``
     - 7
     - ``in_apr_r``, ``store_prior_r`` (the held even RE's priors),
       ``prior_a``, ``pen_odd_r``, ``prior_b``, ``pen_even_r`` and
       ``search_prior_r``
     - the early tap's valid and ``P``, then the combining or search line
       with ``P``
   * - llr_search_pre
     - ``u_llr.u_search.u_search_pre_gate``
     - 1
     - ``phase_mag_r``, ``phase_negative_r``, ``phase_extrinsic_r`` and
       ``phase_valid``, the extrinsic stage of the search path
     - the search line (``S``, with or without priors)
   * - Total
     -
     - 1153
     -
     -

The counter-hypothesis unit holds 492 of these gates, the groups ``chyp_obs``
to ``chyp_redetect_b`` and ``chyp_obs_pen`` to ``chyp_apr_delay``.

The sideband stores and lines of every stage, the top stage's slot-value store
and top position registers, and the counter-hypothesis unit's list minimum,
delay lines, group reductions and decision are not gated. Neither are the
counter-hypothesis unit's shared products: the instances ``u_chyp.u_m_rmul``,
``u_chyp.u_top_rmul``, ``u_chyp.u_low_rmul``, ``u_chyp.u_redetect.u_a_rmul``
and ``u_chyp.u_redetect.u_b_rmul``, the registers ``m_op``, ``m_r_r``,
``m_odd_r``, ``low_r_r``, ``a_pass_r`` and ``b_pass_r`` in ``lcw_chyp``, and
``a_op``, ``b_op``, ``a_r_r``, ``b_r_r``, ``a_odd_r`` and ``b_odd_r`` in
``lcw_chyp_redetect``. They load once per slot or are shared by every mode.

In the rotation unit the record buffers, the valid line and its antenna bits,
the whole datapath of antennas 0 and 1, the sums from the second level on, the
rounding, the saturation and the sideband are not gated.

The prior path keeps its flags on the free clock: the APR bit that each unit
takes from the job context, the flag of every lane pipeline that masks the penalty at its last
add, and the rotation unit's flag that forces ``o_apr`` to zero for REs without
priors and for fill REs. A register behind a closed prior gate keeps the priors
of the last prior RE, and these flags keep them out of every metric and
output, with ``i_test_en`` high or low.

In the QR unit the group state of every block (columns, norms, column shifts,
Q and R included), the scaling block's column magnitudes and rounding shifts,
the bank's operand and schedule registers, the datapath of antennas 0 and 1,
the sums of antennas 0 to 3 from the second level on, the inverse square root
and the store are not gated.

The lanes of the top stage and of every lower stage leave through an output
register on the free clock, which loads zeros for a lane without a candidate.
It can't sit behind a gate, because a closed gate would keep the last
candidate on the port. The units are laid out one at a time, and every lane
output comes straight from a register.

Open cycles
~~~~~~~~~~~

The table gives, for every gate, the cycles in which its enable is high for one
RE, counted from that RE's RX handshake (cycle 0). Phase ``p`` runs over 0 to 2.
Pass ``j`` of a pipeline shared over the three cycles of a slot runs over 0 to
2 as well. A gate that is not listed for a pass or phase stays closed then.

.. list-table::
   :header-rows: 1
   :widths: 26 40 34

   * - Gate
     - Open in cycle
     - When
   * - top_search, stage ``s``
     - ``17 + s``
     - ``S``
   * - top_lane ``l``, choose, square, out
     - ``23 + p``, ``24 + p``, ``25 + p``
     - ``on(p, l)``
   * - lower_slot of stage ``K``
     - ``OFS_K``
     - ``A_K``
   * - lower_rprod of stage ``K``, ``u_rmul_gate``
     - ``OFS_K + 1`` to ``OFS_K + 3``
     - ``A_K``
   * - lower_rprod of stage ``K``, ``u_odd_gate``
     - ``OFS_K + 4``
     - ``A_K``
   * - lower_in, lane ``l``
     - ``OFS_K + p``
     - ``on(p, l)``
   * - lower_pos, lane ``l``, stage ``s``
     - ``OFS_K + s + p``
     - ``on(p, l)`` and ``A_K``
   * - lower_wait, lane ``l``, stage ``s``
     - ``OFS_K + s + p``
     - ``on(p, l)``
   * - chyp_obs, stage ``s``
     - ``70 + j + s``, pass ``j`` for position ``2 - j``
     - ``S``
   * - chyp_flip_shared, ``u_flip_top``, stage ``s``
     - ``69 + s`` (position 3)
     - ``S``
   * - chyp_flip_shared, ``u_flip_low``, stage ``s``
     - ``78 + j + s``, pass ``j`` for position ``2 - j``
     - ``S``
   * - chyp_flip_lane, ``u_flip_top``, lane ``f``, stage ``s``
     - ``69 + s``
     - ``sent[3][f]``
   * - chyp_flip_lane, ``u_flip_low``, lane ``f``, stage ``s``
     - ``78 + j + s``, pass ``j`` for position ``2 - j``
     - ``sent[2-j][f]``
   * - chyp_redetect_a, lane ``f``, stage ``s``
     - ``76 + s``, ``84 + s``, ``92 + s`` (flips of position 3 at positions
       2, 1 and 0)
     - ``sent[3][f]``
   * - chyp_redetect_b, lane ``f``, stage ``s``
     - ``85 + s`` (flips of position 2 at position 1), ``86 + s`` (flips of
       position 1 at position 0), ``93 + s`` (flips of position 2 at
       position 0)
     - ``sent[2][f]``, ``sent[1][f]`` and ``sent[2][f]`` in that order
   * - llr_comb, stage ``s``
     - ``116 + s``
     - rank 1, an SFBC odd RE, or an SFBC even RE that ends its job
   * - llr_comb_scale, stage ``s``
     - ``121 + s`` (x2 of an SFBC odd RE) and ``124 + s`` (x1 of a rank-1 RE,
       of an SFBC even RE that ends its job, and of the pair of an SFBC odd
       RE whose even RE is held)
     - as given
   * - llr_search_scale, stage ``s``
     - ``118 + s + p``
     - ``S``
   * - rot_ant_hi, ``u_hi_in_gate``
     - 3 to 5 (the rotation tap and the two cycles after it)
     - ``E``
   * - rot_ant_hi, ``u_hi_prod_gate``
     - 4 to 6
     - ``E``
   * - rot_ant_hi, ``u_hi_sum_gate``
     - 7
     - ``E``
   * - rot_ant_mid, ``u_mid_in_gate``, ``u_mid_prod_gate``,
       ``u_mid_sum_gate``
     - 3 to 5, 4 to 6 and 7
     - ``M``
   * - rot_apr, ``u_in_gate``, ``u_map_gate``
     - 3, 6
     - ``P``
   * - rot_apr, ``u_oper_gate``, ``u_prod_gate``, ``u_pen_gate``
     - 7 to 9, 8 to 10, 9 to 11
     - ``P``
   * - rot_apr, ``u_out_gate``
     - 12
     - ``P``
   * - top_pri, entry ``e``
     - 13
     - ``S`` and ``P``, in the one entry that the write pointer selects
   * - top_pri, ``u_pri_hold_gate``
     - 23
     - ``S`` and ``P``
   * - top_pen, lane ``l``
     - ``24 + p``
     - ``on(p, l)`` and ``P``
   * - top_apr_out
     - 26
     - ``P``
   * - sb_apr, entry ``e`` of the top stage or of lower stage ``K``
     - 13 or ``OFS_K``
     - ``P``, in the one entry that the write pointer selects
   * - sb_apr, ``u_read_gate`` of the top stage or of lower stage ``K``
     - 25 or ``OFS_K + 11``
     - ``P``
   * - lower_pri of stage ``K``, copy ``c``
     - ``OFS_K + 2 c``
     - ``A_K`` and ``P``
   * - lower_pen, lane ``l``, stage ``s``
     - ``OFS_K + s + p``
     - ``on(p, l)``, ``A_K`` and ``Z_k`` for the stage's position
       ``k = r - 1 - K``
   * - chyp_obs_pen
     - never
     -
   * - chyp_flip_prior, ``u_flip_top``, stage ``s``
     - ``69 + s``
     - ``S`` and ``P``
   * - chyp_flip_prior, ``u_flip_low``, stage ``s``
     - ``78 + j + s``
     - ``S`` and ``P``
   * - chyp_flip_lane_prior, ``u_flip_top``, lane ``f``, stage ``s``
     - ``69 + s``
     - ``sent[3][f]`` and ``P``
   * - chyp_flip_lane_prior, ``u_flip_low``, lane ``f``, stage ``s``
     - ``78 + j + s``
     - ``sent[2-j][f]`` and ``P``
   * - chyp_redetect_a_pen, lane ``f``, stage ``s``
     - ``76 + s``, ``84 + s``, ``92 + s``
     - ``sent[3][f]`` and ``Z_2``, ``Z_1`` and ``Z_0`` in that order
   * - chyp_redetect_b_pen, lane ``f``, stage ``s``
     - ``85 + s``, ``86 + s``, ``93 + s``
     - ``sent[2][f]`` and ``Z_1``, ``sent[1][f]`` and ``Z_0``, and
       ``sent[2][f]`` and ``Z_0``
   * - chyp_pass_prior, ``u_a_prior_gate``
     - 80, 88, 96
     - ``P`` and ``B_3 > 0``
   * - chyp_pass_prior, ``u_b_prior_gate``
     - 89, 90, 97
     - ``P`` and ``B_2 > 0``, ``B_1 > 0`` and ``B_2 > 0`` in that order
   * - chyp_apr_line, line ``m``
     - ``63 + 3 m``
     - ``P``
   * - chyp_apr_delay, line ``m``
     - 99, 102, 105, 108, 111, 114 and 115 for ``m`` = 0 to 6
     - ``P``
   * - llr_apr, ``u_apr_gate``
     - 116
     - ``P``
   * - llr_apr, ``u_store_apr_gate``
     - 117
     - ``P``, an SFBC even RE held for its odd RE, not ``F``
   * - llr_apr, ``u_prior_a_gate``, ``u_pen_odd_gate``, ``u_prior_b_gate``,
       ``u_pen_even_gate``
     - 117, 118, 120, 121
     - ``P`` and as ``llr_comb``
   * - llr_apr, ``u_search_prior_gate``
     - 117
     - ``S``, ``P`` and not ``F``
   * - llr_search_pre
     - ``118 + p``
     - ``S``

Handshakes are a multiple of three cycles apart, and the passes of a shared
pipeline have offsets that differ modulo 3 (for example 77, 85 and 93 in bank
A). Every open cycle of a gate therefore belongs to exactly one RE and one
phase or pass, and a monitor finds it by subtracting the offsets of the table.
The combining scaler is no exception, because the RE one slot before an SFBC
odd RE is its own even RE, which opens no gate of its own.

The QR gates count from the cycle in which the QR unit takes the group
(``i_grp_valid`` and ``o_grp_ready`` high, cycle 0). Projection block ``k``
receives the group in cycle ``T_k = 21 + 25 k``, so ``T_k`` is 21, 46, 71 and
96. Each ``qr_row_hi`` gate opens in the cycles below when ``E`` holds, and the
``qr_row_mid`` gate of the same place when ``M`` holds. The schedule does not
depend on mode, rank or ordering.

.. list-table::
   :header-rows: 1
   :widths: 34 40 26

   * - Gate
     - Open in cycle
     - Cycles per group
   * - ``u_scale``, ``u_hi_prod_gate`` and ``u_mid_prod_gate``
     - 1 to 3, 6 and 7
     - 5
   * - ``u_scale``, ``u_hi_sum_gate``
     - 7 to 9
     - 3
   * - ``u_scale``, ``u_mid_sum_gate``
     - 7 and 8
     - 2
   * - ``u_proj`` of step ``k`` = 0 to 2, ``u_hi_prod_gate`` and
       ``u_mid_prod_gate``
     - ``T_k``, ``T_k + 2`` to ``T_k + 5``, ``T_k + 7`` to ``T_k + 12``
     - 11
   * - ``u_proj`` of step ``k`` = 0 to 2, ``u_hi_sum_gate``
     - ``T_k + 3`` to ``T_k + 14``
     - 12
   * - ``u_proj`` of step ``k`` = 0 to 2, ``u_mid_sum_gate``
     - ``T_k + 3`` to ``T_k + 6``, ``T_k + 8`` to ``T_k + 13``
     - 10
   * - ``u_proj`` of step 3, ``u_hi_prod_gate`` and ``u_mid_prod_gate``
     - 96 and 98
     - 2
   * - ``u_proj`` of step 3, ``u_hi_sum_gate``
     - 99 and 100
     - 2
   * - ``u_proj`` of step 3, ``u_mid_sum_gate``
     - 99
     - 1

Cycle ``T_k`` of a product gate loads the Q column's products, and the later
product cycles are the projections, updates and norms of the bank. The QR unit
takes a group at most every 18 cycles, and the open cycles of one group span
at most 13 cycles of any gate, so every open cycle belongs to exactly one group.
A flush empties the blocks and clears the enables, so a group in flight then
opens a subset of its cycles.

Open cycles per RE
~~~~~~~~~~~~~~~~~~

Summed over the gates of a group, an RE opens the following number of cycles.
All search terms are zero when ``S`` is false.

================== ====================================================
Group              Cycles per RE
================== ====================================================
top_search         ``5 S``
top_lane           ``3 N``, of which ``n_l`` per gate of lane ``l``
lower_slot         ``A_K`` per stage
lower_rprod        ``4 A_K`` per stage, 3 in ``u_rmul_gate`` and 1 in
                   ``u_odd_gate``
lower_in           ``N`` per stage
lower_pos          ``8 N A_K`` per stage
lower_wait         ``10 N`` per stage
chyp_obs           ``24 S``
chyp_flip_shared   ``7 S`` in ``u_flip_top`` and ``21 S`` in ``u_flip_low``
chyp_flip_lane     ``6 B_3`` in ``u_flip_top`` and ``6 (B_2 + B_1 + B_0)``
                   in ``u_flip_low``
chyp_redetect_a    ``24 B_3``
chyp_redetect_b    ``8 (2 B_2 + B_1)``
llr_comb           8 for a rank-1 RE, an SFBC odd RE and an SFBC even RE
                   that ends its job
llr_comb_scale     2 for each x2 or x1 result given above
llr_search_scale   ``6 S``
rot_ant_hi         ``7 E``, 3 in ``u_hi_in_gate``, 3 in ``u_hi_prod_gate``
                   and 1 in ``u_hi_sum_gate``
rot_ant_mid        ``7 M``, split as in ``rot_ant_hi``
qr_row_hi          ``81 E`` per channel group, 40 in the product gates and
                   41 in the sum gates
qr_row_mid         ``73 M`` per channel group, 40 in the product gates and
                   33 in the sum gates
================== ====================================================

The prior gates and the LLR unit's extrinsic stage of the search path
(``llr_search_pre``) add the following. An RE without priors opens none of
them but ``llr_search_pre``, and ``[x]`` is 1 when ``x`` holds and 0
otherwise.

==================== ==================================================
Group                Cycles per RE
==================== ==================================================
rot_apr              ``12 P``, 1 in ``u_in_gate`` and in ``u_map_gate``,
                     3 in each of ``u_oper_gate``, ``u_prod_gate`` and
                     ``u_pen_gate``, 1 in ``u_out_gate``
top_pri              ``2 S P``, 1 over the four entries and 1 in the hold
top_pen              ``N P``, of which ``n_l`` in lane ``l``
top_apr_out          ``P``
sb_apr               ``2 P`` per stage (top and every lower stage), 1 over
                     the four entries and 1 in the read gate
lower_pri            ``3 A_K P`` per stage
lower_pen            ``3 N A_K Z_k`` per stage, ``k = r - 1 - K``
chyp_obs_pen         0
chyp_flip_prior      ``3 S P`` in ``u_flip_top`` and ``9 S P`` in
                     ``u_flip_low``
chyp_flip_lane_prior ``5 B_3 P`` in ``u_flip_top`` and
                     ``5 (B_2 + B_1 + B_0) P`` in ``u_flip_low``
chyp_redetect_a_pen  ``3 B_3 (Z_2 + Z_1 + Z_0)``
chyp_redetect_b_pen  ``3 (B_2 (Z_1 + Z_0) + B_1 Z_0)``
chyp_pass_prior      ``P (3 [B_3 > 0] + 2 [B_2 > 0] + [B_1 > 0])``
chyp_apr_line        ``12 P``
chyp_apr_delay       ``7 P``
llr_apr              ``P`` in ``u_apr_gate``, 1 in ``u_store_apr_gate`` for
                     a held SFBC even RE, 4 in the combining prior gates
                     for an RE that opens ``llr_comb``, and ``S`` in
                     ``u_search_prior_gate``, all with ``P`` and the last
                     two without ``F``
llr_search_pre       ``3 S``
==================== ==================================================

The rotation gates thus open 14 cycles for an eight-antenna RE (7 in each
group), 7 for a four-antenna RE (``rot_ant_mid`` only) and none for a
two-antenna RE.

An eight-antenna channel group thus opens the QR gates for 154 cycles, a
four-antenna group for 73 (``qr_row_mid`` only) and a two-antenna group for
none.

For example a 4x4 single-user RE with 64-QAM at every position and the
default 64-QAM L vector has ``N = 20``. Lanes 0 to 3 are on in all three phases
and lanes 4 to 7 in phases 0 and 1, so ``top_lane`` opens 60 cycles, every
lower stage has a position and opens ``lower_pos`` 160 cycles and
``lower_rprod`` 4, and with ``B_k = 6`` bank A opens 144 and bank B 144. A 2x2
RE with 256-QAM on top and the default 256-QAM L vector has ``N = 24``, opens
``lower_pos`` 192 cycles in lower stage 1 and none in stages 2 and 3, and opens
no flip lane at position 3 and no bank A cycle. A 4x4 single-user RE with
1024-QAM at every position has ``B_k = 10``, so ``chyp_flip_lane`` opens 60
cycles in ``u_flip_top`` and 180 in ``u_flip_low``, and banks A and B open 240
each.

With priors on every position, the 4x4 64-QAM RE above opens ``lower_pen`` 60
cycles in every lower stage, ``top_pen`` 20, ``chyp_flip_lane_prior`` 30 in
``u_flip_top`` and 90 in ``u_flip_low``, and the redetection penalty stages 54
in bank A and 54 in bank B. The same RE with all its prior bytes zero has no
``Z_k``, so it opens no lane penalty stage (``lower_pen`` and both redetection
groups) but every other prior gate: 52 cycles in the rotation unit and the
search stages, 157 in the counter-hypothesis unit and 2 in the LLR unit.

The enables of lower_slot, of the prior store entries (``top_pri``,
``sb_apr``), of the first prior copy of a lower stage and of ``u_llr.u_apr_gate``
are formed from the tap in the same cycle, because those registers load with
the tap. Every other enable is a register output. The
first llr_comb stage takes its enable from the LLR unit's early tap, registered
in cycle 116, so it doesn't see a flush that starts in cycle 117. The stage can
then open in 117 for an RE the flush removes, which is one of that RE's own
open cycles.

A flush clears the taps, while the stages whose lines already hold an RE run
on, so an RE in flight during a flush opens a subset of the cycles above and
never any other cycle. A monitor should leave such REs out of its counts.
