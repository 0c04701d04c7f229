Design review
=============

The architecture was reviewed before design work by reviewers who had only the
requirements and the plan, and a second reading of the plan added four cases
(S1 to S4). The later change of the unit boundaries, which drives every
output between units from a register, had the same review from the requirements
and the documents, and its cases are U1 to U8. Each row is a fault shown with a
concrete case, the fix now in the specification, and the test or run that
covers it. Every test named in this table passes in ``make test``. The accuracy
closure and the output lag count of release 1.2 were reviewed the same way
later, and their cases (A1, A2 and C1) are in the last section.

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 30 27

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - Rank 4, groups of 6 REs, both streams always valid. With four groups of
       lead and a QR latency near 100 cycles, admission fell to one RE per 8.5
       cycles.
     - High
     - QR latency budget 110 (limit 200), a 16-record factorization store, and
       the QR takes a group only when a record is free counting its groups in
       flight.
     - ``top_rate``: rank 4, groups of 6, L total 24, both streams starting
       together, 3.000 cycles per RE
   * - R2
     - A context lives about ``110 + 3N + 137`` cycles, so four contexts needed
       jobs of 26 REs or more for full rate.
     - Medium
     - Eight contexts (twelve since D6) allocated at commit, records carry
       the context tag, and the specification states the minimum full-rate
       job length (12 REs).
     - ``top_jobs`` and ``top_zero_jobs_rate``: back-to-back jobs of 12 REs
       in mixed modes at 3.000 cycles per RE
   * - R3
     - Rank 3, 16-QAM. The list minimum slices to -1 at stage 2, but the flip
       path through +1 re-detects a far better lower layer and ends 15.6 below
       it. A clamp gave a zero LLR and confident wrong lower LLRs.
     - High
     - The hypothesis set is the list and the flip paths. The decision and the
       per-bit minima are taken over the whole set with each member's own bits.
     - The directed cases of ``chyp`` (each decides on a flip path), and
       ``top_r3_mods`` and ``top_r4_mods`` bit-exact against the model
   * - R4
     - A metric difference within half an LSB after scaling, or an exact tie,
       rounded to zero and lost its sign.
     - High
     - Sign from the decision's bit, magnitude ``min(clip, max(1, v))``.
     - ``top_ties``, ``chyp`` (ties), the all-zero ``top_zero_*`` cases, and the
       sign and magnitude checks on every LLR of every top-level run
   * - R5
     - SFBC QPSK with R1 = 3, R2 = 1, y1 = 2.0, y2 = -2.5. Squared distances
       decide +1, and the equal-gain sum of equation (11) of *Unified
       Multi-Mode Signal Detector for LTE-A Downlink MIMO System* (section
       III.C) decides -1.
     - High
     - Successive-cancellation order kept, per-value metrics are the sum of both
       REs' squared distances.
     - ``top_sfbc``: the R5 pair and random pairs of every modulation,
       bit-exact against the model
   * - R6
     - With both groups of an SFBC pair sent in the odd RE's slot, the even RE saw
       three cycles more latency than the odd RE.
     - High
     - Every mode carries a one-slot delay in the LLR unit, so one LAT holds for
       every RE. A gap inside a pair is the one stated exception.
     - ``top_sfbc`` (137 on every RE) and ``top_zero_sfbc_lat`` (gaps inside
       pairs, the even RE at the odd handshake plus 134)
   * - R7
     - An SFBC job ending on an even RE left the LLR unit waiting for a partner,
       so its context and credit never returned.
     - High
     - A job-last even RE is detected alone and flagged. A flush clears the pair
       store.
     - ``top_sfbc_lone``: an SFBC job ending on an even RE, then a good SFBC job,
       bit-exact
   * - R8
     - A short job drained the channel stream into the next job's groups, and a
       lost TLAST made every later job run under the wrong descriptor.
     - High
     - Start flag and tag on both inputs, framing by count, drops only to the next
       job start, records carry the context tag.
     - ``top_err_short``, ``top_err_long``, ``top_err_tlast``, ``top_err_end``,
       ``top_err_tag`` and the ``top_err_ch_*`` cases, each followed by a good
       job, bit-exact
   * - R9
     - A flush with the output stalled inside a two-beat group dropped TVALID
       before the handshake, or reloaded all 64 credits over unread words.
     - High
     - A presented beat holds until taken, the open packet is closed, credits
       reload from the real free count, and inputs drop to the next job start.
     - ``top_flush_output``, ``top_flush_output_rate`` and the
       ``top_flush_channel*`` scenarios, each followed by a good job
   * - R10
     - Under backpressure a context retired at its last write and was reused, so
       the old job's buffered words left with the new job's tag.
     - High
     - Each output buffer entry keeps its own tags.
     - ``top_jobs_stall``: thirty-six 12-RE jobs of mixed modes under long
       output stalls, so that contexts take new jobs while groups of their
       old ones still wait in the output buffer, every TUSER field checked. ``top_q1024_jobs``, ``top_jobs_x2``, ``top_jobs_x4``
       and ``top_a8_jobs72`` reuse contexts the same way at full rate.
   * - R11
     - The SFBC path needed about 13 stages against the 10 budgeted.
     - Medium
     - The LLR unit's budget is 14 cycles using the pair's one-slot delay.
     - ``top_sfbc`` latency, and the LLR unit's synthesis estimate
       (``make synth``)
   * - R12
     - With the weakest column on top and a partial L, 2x2 256-QAM missed the
       sent top symbol three times as often, about 1 dB of loss.
     - Medium
     - Weakest on top only when every active layer's L expands fully, otherwise
       sorted QR, and a disc-shaped 256-QAM default L.
     - Floating-point BER runs of both rules (``dv/model/ber.py``) and the
       fixed-point targets (``make ber``)
   * - S1
     - Job 5's start is lost while jobs 6 and 7 are committed. Dropping up to a
       start tagged 5 would drop every later job and fill all eight contexts.
     - High
     - A start tagged with a later queued job ends every job ahead of it with
       an error, and only starts matching no queued job are dropped.
     - ``top_err_s1`` and ``top_err_ch_start``
   * - S2
     - A 13-RE job with groups of 12 is followed by a job whose first group is
       factored. Its first RE was admitted before its record was loaded, so it
       was rotated with a partly old record.
     - High
     - An RE is admitted only when its record is in a rotation buffer. Three
       buffers keep a one-RE group from costing a slot.
     - ``top_err_s2``, bit-exact
   * - S3
     - A lost TLAST followed by the next job's start left no rule. Framing by
       count ate the new job's first RE, or the old job never retired.
     - High
     - A start inside a job ends it with one flagged fill RE that carries TLAST,
       then the new job starts whole.
     - ``top_err_s3`` and ``top_err_s3_sfbc``
   * - S4
     - A flush between output beats, with TVALID low, dropped the buffer and
       never sent TLAST, so the decoder merged two jobs.
     - High
     - The packer tracks an open packet. After a flush it sends any held beat
       unchanged, then one closing beat with TKEEP zero, TLAST and the flush
       flag.
     - ``top_flush_gap``, ``top_flush_gap_r1_qpsk``, ``top_flush_gap_sfbc``
       and ``top_flush_output``, each followed by a good job
   * - U1
     - A 120-RE job in one group lets the QR unit fill the store, then a job of
       12 REs in groups of 1 follows. The store's read port moves one word per
       cycle, so a four-word record loads every 4 cycles at best, and the job
       cannot keep one RE per 3 cycles although it has 12 REs. This was so
       before the boundary change as well.
     - Medium
     - No design change then. The specification states the full-rate
       condition on group sizes and the rate of a job in groups of one RE, and
       the design states that a record is released one cycle after its last
       RE's rotation tap. The record has since shrunk to three words, so such
       a job runs at one RE per slot while the QR unit writes no record.
     - ``top_groups_one``: that case, bit-exact, latency 137, and the second
       job held to 3.000 cycles per RE, the interface's figure for a job whose
       records are all in the store
   * - U2
     - The credit return runs from ``i_llr_tready`` through the packer into the
       controller's credit count in one cycle, across the unit boundary, and
       the unit budgets left no time for the route between the units.
     - Medium
     - The split now leaves 150 ps for the route between the two units (packer
       out by 1250 ps, controller from 1400 ps), in the one constraint file.
     - ``make pnr`` of both units under the new split: ``lcw_pack`` meets
       setup by 113.6 ps and ``lcw_ctrl`` by 570.5 ps at the slow corner
   * - U3
     - The documents said the aligner's stream readies come from a register,
       yet no input may take a beat in W+1 to W+8 (W is the cycle of the FLUSH
       write's last handshake), and a ready register set in W is still set in
       W+1.
     - Medium
     - Wording. Each ready is a register gated at the block's port with the
       flush and the reset, which the boundary rule allows. The specification
       also states that an LLR beat first presented in W+1 is held until taken
       and ends its group.
     - The protocol checks of every top-level run, which now include W+1 (no
       port takes a transfer in W+1 to W+8, a presented beat holds until
       taken), in the ``flush_*`` tests
   * - U4
     - Outcomes in W+1 were not stated for a STATUS read taken in W, for a
       job's last group written in W, and for a write reported for W+1 that the
       controller masks.
     - Low
     - Three rows in the interface's table of requests that meet: SHADOW_PENDING
       reads 0 with the contexts and BUSY of after W, JOB_DONE and DONE_JOB are
       updated in W+1, and a group due in W+1 is dropped by the packer and not
       counted.
     - ``regs``: the FLUSH write, a STATUS read and a job's last group in one
       cycle and a second job's last group in W+1 (STATUS reads 0x76, DONE_JOB
       counts one job, IRQ_STATUS reads 0x9). In every top-level run,
       assertions of ``tb_top``: no buffer write and no retire from a flush
       cycle, and a retire after every last-group write outside one
   * - U5
     - The cycle of the credit reload during a flush was not stated.
     - Low
     - Stated. The credits reload in every flush cycle from the free count and
       a credit returned in that cycle, and the value of W+8 counts. No design
       change.
     - ``tb_top`` assertion on every flush cycle of the top-level flush tests
   * - U6
     - The SLVERR rule "if SHADOW_PENDING is still set in the write's cycle"
       did not say which cycle.
     - Low
     - The cycle in which the write takes effect, one after its last handshake,
       with an example (a COMMIT handshaken in C makes writes handshaken in C+1
       fail and those from C+2 succeed).
     - ``regs``: the register model decides every write response this way, in
       the shadow-pending cases and in random traffic
   * - U7
     - The design gave the counter-hypothesis sideband as valid in 116 to 118 in
       one place and in phase 0 only, at the unit's offset, in another.
     - Low
     - Stated once: the sideband into the LLR unit is valid in 116 to 118 and
       the per-bit results in 117 to 119. Phase 0 only holds between the search
       units.
     - Every top-level case bit-exact against the model, for example
       ``top_jobs`` and ``top_sfbc``
   * - U8
     - The clock gating section said ``top_search`` stage 5 is read by the lane
       choice in cycles 24 to 26. With the top's gates a cycle earlier it is 23
       to 25.
     - Low
     - Corrected, and every other cycle number of the section checked against
       the gate table.
     - The gating monitor of every top-level run, which holds the gate table

1024-QAM
--------

The 1024-QAM extension had the same review, from the requirements, the
documents and the plan of the extension, and its cases are D1 to D4. Every
test named in this table passes in ``make test``. The accuracy, synthesis and
layout runs named here run outside ``make test``, and the README gives their
figures.

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 30 27

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - D1
     - Single-user rank 4 with 1024-QAM on every layer (40 LLRs, three beats
       per RE), a long job, and TREADY low for one cycle in every 100. No slot
       has a spare beat cycle, so each low cycle delayed every later beat by
       one, and the 64 credits did not slow admission until the backlog
       reached about 55 cycles. After 24 stalls an RE whose own beats all saw
       TREADY high left 161 cycles after its handshake.
     - High
     - Admission waits while the output is behind its schedule. The controller
       counts refused beats, pays them back three cycles per slot without an
       admission, and admits nothing while the count is above 0. A refused
       beat costs at most one admission slot, and the interface states how
       soon after the last refused beat every RE leaves at LAT again. Release
       1.2 also credits the free beat cycles of a slot that admits an RE of
       ``r`` beats (``3 - r``) and admits such an RE while the count is at
       most ``3 - r``, which leaves the rule for three-beat REs as it was.
     - ``top_q1024_stall``: three-beat REs under sparse TREADY-low cycles,
       with an assertion that every RE admitted after the output has caught
       up leaves at LAT. ``top_q1024_rate``: the rate with TREADY high.
       ``top_lag_b1``, ``top_lag_b2`` and ``top_lag_b3``: one-, two- and
       three-beat groups under one pattern of refused beats
   * - D2
     - Multi-user rank 2, a 1024-QAM wanted layer beside a QPSK interferer,
       orthogonal columns of magnitude 1000, no noise, symbol 31+31j. The
       QPSK column set the group shift to 15, the 1024-QAM column scaled to 77
       (76.6 in floating point) and R(1,1) to 154 (153.2). The c4 metric
       difference came out 1242 against 1467, so an LLR of 40 was off by 6,
       about 5% of a clip of 127.
     - Medium
     - The scaled channel keeps two more fraction bits (group shift
       ``msb(m) - 12``), and every later width follows from it. The accuracy
       target is checked on every mix: QPSK beside 1024-QAM in single-user and
       multi-user mode with the 1024-QAM layer wanted, uniform 2x2 and 4x4
       1024-QAM, tiny noise and saturated samples. In 1.1 multi-user 4x4 with
       three QPSK interferers still missed it (3.84%), and distances saturated
       at 21 bits with a PED shift of 16 made the multi-user mixes worse.
       Release 1.2 closes it with a shift of up to three bits per QR column,
       so that the QPSK columns no longer take the wanted column's precision
       (0.89%), together with the bound on the rotated vector and 20-bit
       distances that close the saturated mixes.
     - ``make accuracy``, reported per mix. ``top_q1024_mix_qpsk`` (QPSK
       beside 1024-QAM) and ``top_q1024_mix_qpsk_mu`` (this case, noiseless,
       symbol 31+31j), bit-exact against the model, and ``top_acc_shift_mu``
       (the wanted column below three QPSK columns, wanted on every layer)
   * - D3
     - With level products in every lane, a PAM-32 slicer held 31 compares,
       15 level products, 16 odd products and a 16-way select per dimension.
       The redetection banks' compares grew from 480 to 1,240, the per-bit
       minima by 43%, the SFBC combining trees 2.7 times, and every lower-stage
       lane doubled. The counter-hypothesis unit would have grown by half or
       more, not by the quarter planned.
     - Medium
     - ``R(k,k)`` times the 15 positive levels and the 16 odd magnitudes is
       formed once per position and slot (``lcw_rmul``) and shared by the
       eight lanes of a lower stage and the ten pipelines of a redetection
       bank.
     - ``make synth`` per unit, and the layout of ``lcw_chyp`` in
       ``make pnr``
   * - D4
     - Stages 2 and 3 of the lane already hold three-input adds, and some
       PAM-32 level products (22R, 26R) take two adds, so the lane needed
       eleven stages and LAT reached 152 to 155. Eight contexts sustain jobs
       of N REs only while 21N is at least 110 + LAT, so back-to-back jobs of
       12 REs would have run at one RE per 3.14 cycles.
     - Medium
     - With the level products outside it, the lane keeps eight stages and
       LAT stays at most 142. The interface keeps 12 REs as the full-rate job
       length.
     - ``top_q1024_jobs``: back-to-back 12-RE 1024-QAM jobs at full rate, and
       the latency check in every mode

Eight receive antennas
----------------------

The eight-antenna extension had the same review, from the requirements, the
documents and the plan of the extension, and its cases are D5 to D7. Case D8
belongs to the change to twelve job contexts that closes D6, and D9 came from
the review of that change. Every test named in this table passes in ``make
test``.

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 30 27

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - D5
     - A four-antenna job right after an eight-antenna job. The QR rows 4 to 7
       and the rotation unit's antenna 4 to 7 products sit behind gates that
       stay closed for four-antenna work, so they still held the last
       eight-antenna group's values. A column of parts 4096 on rows 0 to 3
       summed a norm of 2^27 instead of 2^26, R(0,0) came out 11585 instead
       of 8192, and a 16-QAM part of 3 sliced to 1, so every LLR of the job was
       wrong. With the test enable high the rows load zero, so the outputs
       also depended on the test enable. Rows 2 and 3 of two-antenna work
       failed the same way.
     - High
     - The antenna count of the group or RE, carried on ungated registers,
       forces the operands of the unused rows to zero at every sum, so a
       closed gate's stale values never reach a result. Assertions in both
       units check that the masked rows add nothing.
     - ``top_a8_changes`` (jobs of eight, four and two antennas in turn, each
       in the slot after the last) and ``top_test_en_a8_changes``, the same
       beside a twin block with the test enable high, bit-exact in both. The
       gating monitor checks every QR and rotation row gate against the
       antenna count of its group or RE. The QR unit's testbench mixes two-,
       four- and eight-antenna groups with the test enable toggled at random
   * - D6
     - Back-to-back eight-antenna jobs of 12 REs in groups of 6. A context
       lives about ``110 + 3N + LAT`` cycles and eight contexts cover
       ``24N``, which left 5 cycles at ``N = 12``. Two more channel beats, an
       adder level more in each QR step and one more in the rotation added
       about 11 cycles, so 12-RE jobs would have run below one RE per slot.
     - Medium
     - Twelve contexts with a 4-bit context tag. A context lives about
       ``112 + 3N + LAT`` cycles at eight antennas and twelve cover ``36N``,
       which leaves about 140 cycles at ``N = 12``, so the figure also holds
       for a ``LAT`` of up to 160. The QR unit's carry-save sums and the
       rotation unit's rounding keep ``LAT`` at 137. The interface states 12
       REs as the full-rate job length at every antenna count, and the job
       ring that the larger count needs is D8.
     - ``top_a8_jobs`` and ``top_test_en_a8_jobs``: twelve back-to-back
       eight-antenna jobs of 12 REs at 3.000 cycles per RE.
       ``top_a8_jobs72``: 72 such jobs, each context taking six, at 3.000
       (3.028 on the eight-context design), also at random valid and ready
       and beside the twin block. ``top_jobs_x2`` and ``top_jobs_x4``: 24
       back-to-back 12-RE jobs in every mode at two and four antennas, at
       3.000. ``top_jobs_stall``: contexts reused under output stalls.
       ``top_contexts_full``: a commit held with all twelve contexts in use,
       the BUSY error behind it, and its copy when the first job is done.
       ``top_a8_jobs13`` and ``top_a8_rate``: 3.000
   * - D7
     - An eight-antenna job of 12 REs whose source sends RE 3 as one beat and
       RE 7 as three. Paired by count, REs 3 to 7 were formed from halves of
       two REs, were detected and left with no error flag. With one lost beat
       every later RE of the job was wrong and only the last half RE was
       flagged.
     - Medium
     - TUSER bit 1, unused on non-start beats in 1.1, marks the second beat
       of every eight-antenna RE, and the aligner checks it on every beat. A
       wrong RE length ends the job through the error path (a fill RE, the
       new RX_HALF error bit, silent dropping up to the next job start)
       without hanging. Two- and four-antenna jobs do not read the bit.
     - ``top_a8_half_missing`` and ``top_a8_half_extra`` (a lost and an extra
       half RE at the start, middle and end of an eight-antenna job with a job
       queued behind), and the ``_alone`` variants without one.
       ``top_a8_flush_half`` and ``top_a8_reset_half``: a first beat held
       when a flush or reset comes. ``top_a8_err_rx`` and ``top_a8_err_ch``:
       RX and channel packets of the wrong length
   * - D8
     - Twelve contexts and a job ring of twelve entries. A 120-RE job in
       groups of 1 ends with RX TLAST on RE 1 while eleven jobs are
       committed behind it. Its context is retired once RE 1's group is
       written, about 270 cycles after its first channel beat, while the
       channel input, at one beat every two cycles, still frames and discards
       its groups for about 450 cycles more. The thirteenth job is copied into
       the freed context and needs an entry while the first job still holds
       its own, so 13 jobs are queued. A ring of twelve overwrites the first
       job's entry, and the channel input frames the rest of its groups
       against the thirteenth job. Indexed by the low bits of a job count, a
       ring of twelve also needs that count to wrap at 12.
     - High
     - The ring has 16 entries (``RING_N``, the tag's whole range), indexed
       by the low four bits of a six-bit job sequence number, so it wraps
       without a modulo-12 count and holds the 13 jobs (``CTX_N + 1``) with
       three entries to spare.
     - ``top_jobs_ring``: this case, then seven more jobs, so that the ring
       wraps at 16 while the contexts wrap at 12, bit-exact with RX_SHORT.
       ``top_a8_jobs72``: the ring wraps four times and the sequence number
       once. Four of the ten random seeds of ``make test`` hold more than 64
       jobs
   * - D9
     - Twelve jobs committed and a thirteenth held in the shadow. Jobs 0x80
       to 0x8A lose their start beats on both inputs, and 0x86 and 0x89 have
       eight antennas. The start of 0x8B, a four-antenna job, skips 0x80 to
       0x85 from the port. Once 0x86 is the oldest job the block takes the
       start into the hold register, as the interface states, and admits RE 0
       of 0x8B from there after the last skip. The scoreboard and the gating
       monitor judge a start by the job that was oldest before any skip, so
       they took the hold-register take in cycle 568 as RE 0's handshake. They
       reported a latency of 351, RE 1 off the slot grid and gates open for a
       slot with no RE, although every LLR was bit-exact. A start that cuts
       a four-antenna job and names a job queued behind an eight-antenna one
       was misjudged in the same way.
     - Low
     - None in the design, which follows the interface. The scoreboard and
       the gating monitor now take one rule from the testbench package. A
       start is held when an eight-antenna job is in progress with no first
       beat held, or when an eight-antenna job is queued ahead of the job
       that it names, whether the start first cuts a job or not.
     - ``top_jobs_skip12``: this case, with RE 0 of 0x8B at ``LAT`` from its
       slot. ``top_jobs_skip12_x4``: the same skips of eleven jobs with two
       and four antennas only, the thirteenth job taking a queued job's tag.
       ``top_jobs_cut_hold``: a start that cuts a four-antenna job, the same
       with a four-antenna job skipped as well, and one that comes in place
       of an eight-antenna job's second beat, each naming a job behind an
       eight-antenna one. Each is bit-exact, and the testbench without the
       rule failed ``top_jobs_cut_hold`` on the first of them

Accuracy closure and output lag count
-------------------------------------

The two later changes of release 1.2, the accuracy closure of the detection
arithmetic and the lag count's credit for free beat cycles, were reviewed from
the requirements and the interface, detection and design pages. Cases A1 and
A2 belong to the accuracy closure and C1 to the lag count. We worked A1
through the reference model against its own floating-point run, with 2,000 REs
per point, and C1 through a cycle model of the interface's rules for the lag
count and the output schedule.

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 30 27

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - A1
     - Multi-user 4x4 with a 1024-QAM wanted layer (layer 0) beside three QPSK
       interferers on i.i.d. Rayleigh channels, the wanted layer's channel 6 dB
       below the interferers' and its own SNR 36 dB. The mean absolute LLR
       error is 2.82% of the clip, against 0.84% at equal power, and with the
       wanted layer 12 dB below it is 9.84%. The column shift keeps the weak
       column's bits through Q, but R, the rotated vector and the distances
       stay in the common scale of the QPSK columns. The PED's shift of 12 then
       floors every squared distance in units that one symbol step of the weak
       layer barely spans, so the target is missed on a normal multi-user
       channel that the accuracy mixes, all at equal power, did not contain.
     - Medium
     - Fixed in release 1.3. The PED shift is chosen per group from the factor
       that maps a metric to an LLR, so an LLR unit spans four to eight metric
       units in every group (``detection.rst``, Metric scale), with metrics of
       28 bits and distances of 21. The column shift's cap rose from 3 to 7,
       and R and the rotated vector keep one more fraction bit. The shift
       alone gave 2.14% and 6.63% on the model. Release 1.2 left the miss
       open after a PED shift of 10 (0.93% and 4.44%) and a column shift
       capped at 6 (1.78% and 6.73%).
     - ``make accuracy``: mixes ``mu-1024qam-qpsk-4x4-6db`` and
       ``mu-1024qam-qpsk-4x4-12db`` at 30 and 36 dB, 0.83% and 1.26%
   * - A2
     - Any SFBC job, whose rank is always 2. The rotation step clamps ``z_2``
       and ``z_3`` (``F_odd``, the odd RE's factorization) to ``B_2`` and
       ``B_3``, and the next sentence gives ``z = 0`` at every position at or
       above the rank. Read as written, this zeroes the odd RE's whole rotated
       vector while ``R'`` stays, so the metrics of ``x1`` and ``x2`` in every
       pair carry the terms of an odd RE that received nothing. The model keeps
       positions 2 and 3 in SFBC mode, and the design swaps them into the odd
       RE's sideband after the clamp.
     - Low
     - Specification only. The zero rule excepts positions 2 and 3 of an SFBC
       job, and the SFBC section states that ``z'`` and ``R'`` are positions 2
       and 3 of the record.
     - ``top_sfbc``: SFBC pairs of every modulation and the R5 pair, bit-exact
       against the model, which keeps positions 2 and 3
   * - C1
     - A job of 12 REs with 40 LLRs (three beats) and then a long rank-1 QPSK
       job (one beat), both admitted at full rate, with ``i_llr_tready`` high
       only in every third cycle. The first beat is refused in cycle 139 with
       46 REs in flight, and the three-beat groups leave the output 52 cycles
       behind its schedule. From then on each slot adds two refused beats and
       its one-beat RE takes two off, so the count stays at 2 or less and an RE
       is admitted in every slot. Every later RE leaves 189 cycles after its
       handshake, and all 64 buffer entries are in use from cycle 216, where
       the credits take over holding admission back. The interface says
       admission waits while the output is further behind its schedule than the
       free cycles of the RE to be admitted can absorb, and R10 says the 64
       entries no longer fill. Both are wrong. The 1.1 rule holds at most 47
       entries in the same case.
     - Low
     - Specification only, with no design change. Every RE admitted 3 cycles or
       more after the last refused beat still leaves at ``LAT``, because the
       free cycles credited for the slots in flight reach the output ahead of
       it, and the credits keep the buffer safe. The interface should say that
       the count holds the refused beats not yet matched by the free cycles of
       the slots admitted since, and R10 should drop its claim. Both are now
       so.
     - ``top_lag_fill``: this case, every beat bit-exact with its tags, and
       the cover point of all 64 credits taken

Iterative detection with a priori LLRs
--------------------------------------

Release 1.3 had the same review, from the requirements, the documents and the
plan of the extension, and its cases are P1 to P5. We worked P1, P2 and P4
through the reference model, which computes the extrinsic value bit for bit,
against the exhaustive max-log MAP with the same priors, and P3 and P5 through
a cycle count of the aligner's buffer and the output's flow control. P6 came
from the model's runs of the prior BER figure and P7 from the review of the
prior stream's framing.

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 30 27

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - P1
     - A job with priors and a group whose ``NVI_M`` is 0, which is legal and
       is what the zero groups of CH_END_EARLY and CH_SHORT carry. The LLR
       factor is then 0, so every a posteriori value has magnitude 1 with the
       decision's sign, and subtracting a prior of +100 in LLR units sends -99
       or -101. With no channel information the extrinsic value must be 0. A
       tiny factor fails the same way through a saturated metric.
     - High
     - The extrinsic value is formed in the metric domain. The bit's own
       converted prior is taken out of its metric difference before the
       scaling, which cancels it exactly, so a zero factor gives 0. The prior
       weight is capped at 128 metric units per LLR unit, so the penalties of
       an RE stay below ``2^20`` and never saturate a metric, and a zero factor
       takes the cap.
     - ``top_apr_nvi`` (zero and tiny noise weights with priors of magnitude
       up to 127) and ``top_apr_zero_channel``, bit-exact against the model.
       The case generator and the model's self-checks compare the model's
       extrinsic values against the exhaustive max-log MAP with the same
       priors
   * - P2
     - A 2x2 16-QAM job with priors, an all-zero channel and priors
       ``b0 = +50`` and ``b2 = -50`` on the layer at position 0. Slicing with
       ``R = 0`` gives -3 for every list member, so ``M`` pays 50. The flip
       path of ``b0`` takes the nearest value with ``c0`` flipped, 1 by the
       tie rule, which pays ``b2``'s 50, so the difference is 0 and the
       extrinsic value is -51. Exact max-log MAP takes 3, with no penalty, so
       the a posteriori value is +50 and the extrinsic value 0.
     - High
     - At its own position a flip path also scores the value with the bit
       flipped whose other label bits follow their priors' signs, and keeps
       it only when its distance plus penalty is strictly lower, so zero
       priors detect exactly as no priors.
     - ``top_apr_zero_channel``: all-zero channels with strong priors in every
       mode, bit-exact against the model, whose extrinsic values the case
       generator checks against the exhaustive max-log MAP. The prior BER
       and accuracy figures of ``make ber`` and ``make accuracy``
   * - P3
     - Three-beat prior groups with TVALID always high, a registered ready and
       a registered group-complete flag. For RE ``n + 1`` to be admitted one
       slot after RE ``n``, five beats must be held when the sixth arrives,
       which fills a six-beat buffer, so ready drops for a cycle every slot.
       Admissions then fall in cycles 6, 9, 15, 18, 24 and 27, 4.5 cycles per
       RE.
     - Medium
     - The buffer holds three groups (nine beats).
     - ``top_apr_rate``: three prior beats per RE from a source that presents
       a beat every cycle, measured at 3.000 cycles per RE. The test also
       passes with two groups, because its source runs ahead of the RX
       stream, so it does not show the case above (README, known issues)
   * - P4
     - A 4x4 job with QPSK on layer 0 and 16-QAM on layers 1 to 3, with layer
       2 sorted to position 0. The LLR unit's values are in position order,
       because the packer restores the layer order after it, so position 0's
       four values would meet layer 0's two prior bytes and layer 1's first
       two.
     - Medium
     - The subtraction happens in the metric domain (P1), with priors that the
       rotation unit moves into position order by the record's layer map.
     - ``top_apr_order``: sorted layer orders that differ from the output
       order, mixed modulations, bit-exact against the model, and every
       single-user test with priors
   * - P5
     - Job A without priors is leaving on the LLR output and job B with priors
       is next, its priors coming from the decoder that consumes A's LLRs. The
       decoder holds TREADY low until its prior output drains. The lag count
       stops admission, the prior buffer fills and holds its ready low, and
       neither side moves again.
     - Medium
     - The prior buffer waits for admission once full, and the interface
       states that a prior source must never hold the LLR output's TREADY low
       while it waits for its own prior beats to be taken.
     - ``top_apr_hold_prior``: a job without priors leaves with TREADY held
       low while the prior stream is stalled at the next job's start, the RX
       input stops with REs waiting, the priors resume and the prior input
       takes seven beats and stops, then TREADY is released, every group
       bit-exact and none lost. ``top_apr_stall``: random output stalls while
       the prior stream pauses at a job's start
   * - P6
     - A single-user or multi-user search job with priors on an all-zero
       channel, for example 2x2 QPSK with ``NVI_M = 0x8000``, ``NVI_E = 16``,
       scale 1.0 and priors -128, -102, -68 and +108 in group order. Exact
       max-log MAP sends extrinsic 0 for every bit, and the block sends -108,
       -108, -108 and 0. The lower stages and the redetection lanes slice by
       distance alone, as the plan fixes, so with a zero or a tiny noise
       weight the list and the flip paths below the top hold only values that
       the priors rule out, and a prior outweighs every distance. With
       consistent priors the same effect costs the a posteriori BER of 4x4
       16-QAM 1.13 dB against max-log MAP at a mutual information of 0.5
       (1.08 dB with another seed), against the target of 1.0 dB, and 2.51 dB
       at 0.75. 2x2 256-QAM meets at 0.5 (0.62 dB).
     - High
     - Open. The lower stages and redetection lanes need a second value per
       dimension, the sliced value with the label bits that have priors set
       to their priors' signs, kept when its distance plus penalty is lower,
       and the top stage must rank by distance plus penalty where its L
       vector does not expand fully. On an earlier model of the same
       arithmetic the second value brought the gaps at 0.75 to 0.62 and
       0.85 dB, and both changes together to 0.63 and 0.54 dB and made every
       mode exact on a zero channel. The lane pipeline must keep its eight
       stages (Stage timing), so the second value does not fit as it stands.
       The miss and the zero-channel cases are listed in the README's known
       issues.
     - ``make ber`` (the 4x4 16-QAM prior case at 0.5 misses, and the run
       exits non-zero), the model's checks ``zero_channel_priors_search_modes``
       and ``tiny_noise_weight_search_modes`` in ``dv/model/check_model.py``,
       listed there as known failures
   * - P7
     - A four-layer 256-QAM job with priors (32 LLRs, two prior beats per RE)
       whose decoder drops one prior beat of RE 3. The prior input frames
       groups by count, so every later group of the job is formed from the
       second beat of one RE and the first of the next, is used, and leaves
       with no error flag. The job's end is seen at TLAST, one beat early,
       which raises APR_SHORT and zeroes only the last group.
     - Medium
     - Open in this release. The prior stream has no boundary mark, unlike
       the received vectors of eight-antenna REs (D7). A TUSER bit that
       non-start beats leave unused could mark a group's first beat, as the
       half flag does, and a mismatch would take the APR_SHORT path. The
       weakness is listed in the README's known issues.
     - ``top_apr_err_short_mid``: a group cut short in the middle of a job
       zeroes and flags that group and the rest, bit-exact. No test drops a
       beat inside a job that keeps its TLAST, because the outcome above is
       what the interface allows

Lost and damaged job starts
---------------------------

Up to release 1.3 an input dropped a beat without a start, and a start that
named no queued job, until a later job's start skipped the job. When no such
start came, the block waited for a flush. Its replacement frames those beats
as a run against the oldest queued job (``interface.rst``, Jobs and framing),
and it had the same review from the requirements and the interface. L1 is
the case that showed the fault, and L2 to L7 came from working the first
version of the run rules through lost starts, damaged tags, stray beats,
leftover beats, resets and flushes on the three inputs. L8 and L9 are the two
cases in which a job still waited after the runs, a start with a recently
passed job's tag and a prior stream that lags by more jobs than contexts.
Their fixes, per-tag marks and a bounded prior queue, had the same review, which
found L10 to L15.

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 30 27

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - L1
     - From reset, job 0 (4 REs, priors) and jobs 1 to 11 (no priors) hold
       every context, and job 12 (priors) waits in the shadow. Job 0's four
       prior beats come with the start flag clear, or with tag 250. The prior
       input drops them and waits for a start, job 0's RE 0 waits for its
       priors, jobs 1 to 11 wait behind it, and job 12 can't leave the
       shadow, so its start never comes. STATUS reads 0xC5 with no LLR beat
       out until a flush. The RX and channel inputs fail the same way.
     - High
     - The beats are a run against the oldest queued job. A run whose end
       mark completes that job's length ends the job as a skip does, with
       the start error: a fill RE on the RX input, zero groups on the
       channel and prior inputs.
     - ``top_lost_apr_full``, ``top_lost_apr_full_tag``,
       ``top_lost_apr_free``, ``top_lost_apr_free_q1024``,
       ``top_lost_rx_full``, ``top_lost_rx_full_a8`` and
       ``top_lost_ch_full``, each from reset and behind a clean job
       (``_behind``), bit-exact. Each fails on the 1.3 RTL
   * - L2
     - A 12-RE job whose RX TLAST comes spuriously on RE 3, then a 4-RE job.
       REs 4 to 11 have no start. With a run that ends a job as soon as it
       reaches the job's length, they end the 4-RE job at RE 7, and its own
       start is then dropped. The tail behind an early end flag, the data of
       a refused commit and a job sent twice do the same.
     - High
     - A run ends a job only when its end mark is the beat that completes
       the length. Any other run is dropped through its end mark.
     - ``top_run_past_length``, ``top_silent_long``,
       ``top_apr_silent_long``, ``top_silent_end_missing``
   * - L3
     - Jobs J1 to J9 of 4 REs queued, and J1's start tag damaged to J3's.
       J1 and J2 are skipped and J3 takes J1's beats. J2's own start then
       names no queued job and begins a run that ends J4, J3's ends J5, and
       so on, with one remembered tag covering only the last job a run ended.
     - High
     - A skip marks the tags of the jobs it skips and of the job it starts,
       and a start with a marked tag that no queued job has is a late start,
       dropped with a silent drop behind it. A flush keeps the marks (L8).
     - ``top_run_late_start``, ``top_apr_run_late_start``
   * - L4
     - A reset or a flush in mid-job, with the source still sending the cut
       job's beats and the next job committed at once. With no silent drop
       the leftover beats are a run against the new job.
     - High
     - A flush that finds partial input starts a silent drop, which ends at
       the end mark or a start, and a run only ends a job on an exact match
       (L2). After a reset there is no silent drop, so that the first job's
       lost start is caught, and leftover beats at most raise the start
       error unless they frame exactly as the new job.
     - ``top_flush_cut_commit``, ``top_flush_lost_start``, and the reset
       and flush scenarios of ``make test``
   * - L5
     - A job with RX_LONG and no TLAST at all, then the last job with its
       start lost. The silent drop behind RX_LONG takes the last job's beats
       through its TLAST and forms no run, so that job waits with only
       RX_LONG raised.
     - Medium
     - Open. Two faults on one input. A silent drop that framed a queued job
       exactly would also end it, but it would then end the next job
       whenever a long job's extra beats happen to match its length. Listed
       in the README's known issues.
     - ``top_run_after_long`` covers the single fault: a lost start behind
       a long job whose extra beats end at TLAST
   * - L6
     - The last job's first channel packet loses its TLAST. Its second
       packet's beats are dropped as the first packet's extra beats, end
       mark included, and the job waits for a group that never comes. This
       rule is older than the runs.
     - High
     - Open. The channel input would have to close a packet at its length
       and stop dropping extra beats at a beat with the end flag while the
       job's last group is due. Listed in the README's known issues.
     - No test
   * - L7
     - Every job with tag 0, and a spurious TLAST in a job whose tail frames
       exactly as the next job. The next job is ended, and each later job's
       start then matches the job after it, so every job takes the beats of
       the one before.
     - Medium
     - The checks can tell jobs apart only by tag. The interface states that
       with repeated tags a lost or damaged start can give one job the beats
       of another.
     - No test
   * - L8
     - Job P (tag 1) done with its own start. Job 0 (tag 2, priors) and jobs
       1 to 11 (no priors) hold every context, and job 12 (priors) waits in
       the shadow. Job 0's prior start carries tag 1. With the tags of the
       last twelve passed jobs, that start is late and dropped, so job 0
       waits for ever and the RX input holds jobs 1 to 11 behind it. On the
       RX or channel input a job with no later job committed waits the same
       way.
     - High
     - An input marks only the tags of jobs it passed without their own
       start (skipped or ended by a run) and of a job that a skip started.
       A start of no queued job is late only when its tag is marked, and any
       other one begins a run. There is a mark for every tag, so a mark
       holds however many jobs pass without their own starts.
     - ``top_recent_apr_full``, ``top_recent_rx`` and ``top_recent_ch``,
       each from reset and behind a clean job, and ``top_late_far_rx``.
       Each fails on the RTL with the last twelve tags
   * - L9
     - Jobs 0 to 19 with priors and the prior stream held. The RX stream
       lost jobs 0 to 7, whose contexts free when job 8's start skips them,
       and jobs 12 to 19 are committed. A queue of sixteen prior jobs that
       keeps every job until the prior input passes it overflows, and an
       assertion fires with the thirteenth. Once the RX input has passed
       more than twelve jobs since a job ended, the job's age no longer
       tells that it ended, and its priors would be stored as a live job's.
     - High
     - The queue keeps a sticky ended bit per job. A job with priors copied
       into a context while the queue holds sixteen evicts the oldest,
       which the twelve contexts make an ended job, and its tag gets a quiet
       mark. A quiet start raises nothing and is dropped with a silent drop
       behind it.
     - ``top_apr_queue_one``, ``top_apr_queue_eight``,
       ``top_apr_queue_plain`` (one ended job, then fourteen jobs without
       priors) and ``top_apr_queue_evicted`` (a malformed evicted job
       raises nothing, a malformed queued ended job raises APR_SHORT). Each
       fails on the RTL with the old queue
   * - L10
     - Two faults on one input. Job P's start is lost, and its run ends it
       and marks tag 1. P's own start never comes. Job 0's start tag is then
       damaged to 1, so it is a late start, and job 0 waits for a later start
       or a flush.
     - Medium
     - A start that names the oldest queued job and skipped none clears
       every mark, because an in-order source sends no earlier start after
       it. The damaged tag must then meet a mark set since the last such
       start. The case of two faults on neighbouring jobs stays open and is
       listed in the README's known issues.
     - ``top_marks_cleared_rx``: after a job sent correctly, a damaged tag
       equal to an earlier run-ended job's ends its job. The two-fault case
       has no test
   * - L11
     - A prior stream that lags the RX stream, and a later job with priors
       that reuses the tag of an earlier one whose prior beats are still to
       come. The earlier job's start matches the later queued job, which
       skips every job between and takes the earlier job's priors, unflagged.
     - Medium
     - The checks tell jobs apart only by tag. The interface states that a
       lagging prior stream with repeated tags can give one job the priors
       of another.
     - No test
   * - L12
     - Job A sent twice, then job B of the same length. A's second start is
       not marked, so it begins a run that ends B, and B's own start is then
       late. The twelve-tag rule dropped it as a late start.
     - Low
     - None. A repeated start cannot be told apart from a damaged tag that
       names an earlier job, which must begin a run (L8). Stated in the
       interface.
     - The model's self-check (``dv/model/check_model.py``)
   * - L13
     - A flush with a prior backlog, then new jobs with priors committed.
       The backlog's beats name no queued job and form runs that end the
       new jobs.
     - Medium
     - The interface states that a flush empties every input's queue and
       keeps the marks, and that a source must drop its backlog at a flush.
     - No test
   * - L14
     - A job with priors copied into a context in the cycle that the prior
       input takes the start of the job it evicts. Whether the start opens
       the job (and its errors count) or is a quiet start depended on the
       order.
     - Low
     - The interface states that a start taken in that cycle is judged after
       the eviction, and that a run ending the job in that cycle ends it
       instead.
     - The prior receiver's assertions in every top-level test. No directed
       test
   * - L15
     - A tag with a quiet mark that a later job with the same tag, skipped,
       marks again. The text made its start both late and quiet.
     - Low
     - A tag has one mark at a time, and a new mark replaces the old one.
     - The model's self-check
