Design review
=============

The architecture was reviewed before design work by reviewers who had only the
requirements and the plan, and a second reading of the plan added four cases
(S1 to S4). Each row is a fault shown with a concrete case, the fix now in the
specification, and the test or run that covers it. Every test named here passes
in ``make test`` on the current design.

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
     - Eight contexts allocated at commit, records carry the context tag, and
       the specification states the minimum full-rate job length (12 REs).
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
       decide +1, the equal-gain sum of the reference's equation (11) decides -1.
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
     - ``top_zero_jobs`` and ``top_r4_mods``: long output stalls fill the 64
       entries across short jobs of mixed modes, every TUSER field checked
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
