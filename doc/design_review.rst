Design review
=============

The architecture was reviewed before design work by reviewers who had only the
requirements and the plan, and a second reading of the plan added four cases
(S1 to S4). Each row is a fault shown with a concrete case, the fix now in the
specification, and the test or run that covers it. A test named here is listed
with its status in the README's results and known issues.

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
     - Top-level full-rate test with groups of 6 and both streams starting
       together (``top_rate``)
   * - R2
     - A context lives about ``110 + 3N + 137`` cycles, so four contexts needed
       jobs of 26 REs or more for full rate.
     - Medium
     - Eight contexts allocated at commit, records carry the context tag, and
       the specification states the minimum full-rate job length (12 REs).
     - Back-to-back jobs of 12 REs in mixed modes at full rate (``top_jobs``)
   * - R3
     - Rank 3, 16-QAM. The list minimum slices to -1 at stage 2, but the flip
       path through +1 re-detects a far better lower layer and ends 15.6 below
       it. A clamp gave a zero LLR and confident wrong lower LLRs.
     - High
     - The hypothesis set is the list and the flip paths. The decision and the
       per-bit minima are taken over the whole set with each member's own bits.
     - Directed case in the counter-hypothesis testbench (``chyp``) and random
       rank-3 and rank-4 top-level cases
   * - R4
     - A metric difference within half an LSB after scaling, or an exact tie,
       rounded to zero and lost its sign.
     - High
     - Sign from the decision's bit, magnitude ``min(clip, max(1, v))``.
     - Ties, all-zero channels and near ties at the top level, with the sign
       and magnitude checks on every LLR
   * - R5
     - SFBC QPSK with R1 = 3, R2 = 1, y1 = 2.0, y2 = -2.5. Squared distances
       decide +1, the equal-gain sum of the reference's equation (11) decides -1.
     - High
     - Successive-cancellation order kept, per-value metrics are the sum of both
       REs' squared distances.
     - Directed SFBC case and random SFBC pairs at the top level
   * - R6
     - With both groups of an SFBC pair sent in the odd RE's slot, the even RE saw
       three cycles more latency than the odd RE.
     - High
     - Every mode carries a one-slot delay in the LLR unit, so one LAT holds for
       every RE. A gap inside a pair is the one stated exception.
     - SFBC latency test with consecutive pairs and with gaps inside pairs
   * - R7
     - An SFBC job ending on an even RE left the LLR unit waiting for a partner,
       so its context and credit never returned.
     - High
     - A job-last even RE is detected alone and flagged. A flush clears the pair
       store.
     - Short SFBC job ending on an even RE, then a good SFBC job checked bit-exact
   * - R8
     - A short job drained the channel stream into the next job's groups, and a
       lost TLAST made every later job run under the wrong descriptor.
     - High
     - Start flag and tag on both inputs, framing by count, drops only to the next
       job start, records carry the context tag.
     - Short job, long job, lost TLAST, lost end flag and wrong tag, each followed
       by a good job checked bit-exact
   * - R9
     - A flush with the output stalled inside a two-beat group dropped TVALID
       before the handshake, or reloaded all 64 credits over unread words.
     - High
     - A presented beat holds until taken, the open packet is closed, credits
       reload from the real free count, and inputs drop to the next job start.
     - Flush with the output stalled inside a group and inside a channel packet,
       then a good job
   * - R10
     - Under backpressure a context retired at its last write and was reused, so
       the old job's buffered words left with the new job's tag.
     - High
     - Each output buffer entry keeps its own tags.
     - 64 groups held across five or more short jobs of different modes, with
       every TUSER field checked
   * - R11
     - The SFBC path needed about 13 stages against the 10 budgeted.
     - Medium
     - The LLR unit's budget is 14 cycles using the pair's one-slot delay.
     - SFBC latency test, and synthesis timing of the LLR unit
   * - R12
     - With the weakest column on top and a partial L, 2x2 256-QAM missed the
       sent top symbol three times as often, about 1 dB of loss.
     - Medium
     - Weakest on top only when every active layer's L expands fully, otherwise
       sorted QR, and a disc-shaped 256-QAM default L.
     - Floating-point BER runs for both rules (``make ber``)
   * - S1
     - Job 5's start is lost while jobs 6 and 7 are committed. Dropping up to a
       start tagged 5 would drop every later job and fill all eight contexts.
     - High
     - A start tagged with a later queued job ends every job ahead of it with
       an error, and only starts matching no queued job are dropped.
     - Lost start followed by two good jobs at the top level
   * - S2
     - A 13-RE job with groups of 12 is followed by a job whose first group is
       factored. Its first RE was admitted before its record was loaded, so it
       was rotated with a partly old record.
     - High
     - An RE is admitted only when its record is in a rotation buffer. Three
       buffers keep a one-RE group from costing a slot.
     - That sequence at the top level, checked bit-exact
   * - S3
     - A lost TLAST followed by the next job's start left no rule. Framing by
       count ate the new job's first RE, or the old job never retired.
     - High
     - A start inside a job ends it with one flagged fill RE that carries TLAST,
       then the new job starts whole.
     - Lost TLAST followed by a good job, in single-user and SFBC modes
   * - S4
     - A flush between output beats, with TVALID low, dropped the buffer and
       never sent TLAST, so the decoder merged two jobs.
     - High
     - The packer tracks an open packet. After a flush it sends any held beat
       unchanged, then one closing beat with TKEEP zero, TLAST and the flush
       flag.
     - Flush with TVALID low in mid-job and with a beat held, then a good job
