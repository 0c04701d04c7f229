Interface
=========

Longclaw-MIMO takes received vectors and channel groups on two AXI4-Stream
inputs, detects one resource element (RE) per slot of three cycles, and sends
8-bit max-log LLRs on one AXI4-Stream output. For iterative detection a job
can also take a priori LLRs from the channel decoder on a third input and then
sends extrinsic LLRs. Software configures it through an
AXI4-Lite port. Everything runs on one clock, ``i_clk``, with one synchronous
active-low reset, ``i_rst_n``. The arithmetic behind the LLRs is in
``detection.rst``.

A job is a run of REs under one descriptor. An RE is one received vector of two,
four or eight antennas, as the job's descriptor chooses. A channel group is one
channel estimate and one inverse noise variance shared by a run of consecutive
REs of a job (the group size). Software commits a descriptor, then sends the
job's channel groups and REs on the two inputs, which may run independently of
each other. A job with priors also sends one prior group per RE on the prior
input.

Ports
-----

==================  =====  =====  ===============================================
Port                Dir    Bits   Meaning
==================  =====  =====  ===============================================
i_clk               in     1      Clock, 400 MHz
i_rst_n             in     1      Synchronous reset, active low
i_test_en           in     1      Scan test enable, static in functional use
i_s_axil_awvalid    in     1      AXI4-Lite write address
o_s_axil_awready    out    1
i_s_axil_awaddr     in     12
i_s_axil_wvalid     in     1      AXI4-Lite write data
o_s_axil_wready     out    1
i_s_axil_wdata      in     32
i_s_axil_wstrb      in     4
o_s_axil_bvalid     out    1      AXI4-Lite write response
i_s_axil_bready     in     1
o_s_axil_bresp      out    2
i_s_axil_arvalid    in     1      AXI4-Lite read address
o_s_axil_arready    out    1
i_s_axil_araddr     in     12
o_s_axil_rvalid     out    1      AXI4-Lite read data
i_s_axil_rready     in     1
o_s_axil_rdata      out    32
o_s_axil_rresp      out    2
i_rx_tvalid         in     1      Received vector stream
o_rx_tready         out    1
i_rx_tdata          in     128
i_rx_tuser          in     9
i_rx_tlast          in     1
i_ch_tvalid         in     1      Channel group stream
o_ch_tready         out    1
i_ch_tdata          in     256
i_ch_tuser          in     10
i_ch_tlast          in     1
i_apr_tvalid        in     1      Prior stream (a priori LLRs)
o_apr_tready        out    1
i_apr_tdata         in     128
i_apr_tuser         in     9
i_apr_tlast         in     1
o_llr_tvalid        out    1      LLR stream
i_llr_tready        in     1
o_llr_tdata         out    128
o_llr_tkeep         out    16
o_llr_tuser         out    27
o_llr_tlast         out    1
o_irq               out    1      Interrupt, active high, level
==================  =====  =====  ===============================================

The AXI4-Lite port has no PROT signals. All streams follow the AXI4-Stream
rules. A beat transfers in a cycle with TVALID and TREADY high, and a presented
output beat holds its TVALID and every other signal until it is taken.

Test enable
-----------

``i_test_en`` is for scan test. While it is high, every internal clock gate is
open, so every register of the block is clocked on every cycle and a scan chain
can shift through all of them. It is never used as data.

In functional operation ``i_test_en`` is static. Tie it low, or set it before
``i_rst_n`` rises and hold it until the next reset. No output depends on a
closed gate to keep a value, so the block behaves the same with the input high
as with it low. Every output carries the same values in the same cycles, and
only the power differs. The block is not specified for a change of
``i_test_en`` while it is out of reset.

Received vectors
----------------

A beat holds four antennas. Antenna ``a`` (0 to 3) sits at
``tdata[32a+15:32a]`` (real) and ``tdata[32a+31:32a+16]`` (imaginary), signed 16
bits. An RE of a two- or four-antenna job is one beat. An RE of an
eight-antenna job is two beats, antennas 0 to 3 and then antennas 4 to 7 in the
same layout, and its second beat carries the half flag.

========  =========  ===================================================
TUSER     Bits       Meaning
========  =========  ===================================================
start     [0]        First beat of a job
tag       [8:1]      Job tag, checked when start is set
half      [1]        Second beat of an eight-antenna RE, read when start
                     is clear
========  =========  ===================================================

TLAST marks the last beat of the job's last RE. A start beat is always the
first beat of an RE, so the half flag and the tag never meet. In two- and
four-antenna jobs the half flag is not read, and a 1.1 source that leaves the
tag bits of non-start beats at any value keeps working.

An eight-antenna RE is admitted with its second beat. Its first beat is taken
earlier, into a register of the aligner, and the RE's handshake, from which
``LAT`` counts, is that of the second beat. The first beat is taken before the
aligner has seen it (see Jobs and framing), and then judged from the register.

Channel groups
--------------

A group of a two- or four-antenna job is three beats. Beat 0 holds layers 0
and 1 and beat 1 layers 2 and 3, with ``H[a][l]`` at
``tdata[128c+32a+15:128c+32a]`` (real) and ``tdata[128c+32a+31:128c+32a+16]``
(imaginary), where ``c`` is ``l`` for beat 0 and ``l-2`` for beat 1. Beat 2
holds ``NVI_M`` in ``tdata[15:0]`` and ``NVI_E`` in ``tdata[21:16]``. Other bits
are ignored. TLAST is set on beat 2.

A group of an eight-antenna job is five beats. Beats 0 and 1 hold antennas 0 to
3 as above, beats 2 and 3 hold antennas 4 to 7 in the same layout (antenna
``a`` at the place of antenna ``a-4``), and beat 4 holds the noise weight as
beat 2 does above. TLAST is set on beat 4.

========  =========  ===================================================
TUSER     Bits       Meaning
========  =========  ===================================================
start     [0]        First beat of a job's first group
end       [1]        Set on the beats of the job's last group
tag       [9:2]      Job tag, checked when start is set
========  =========  ===================================================

Channel entries of layers at or above the rank are ignored, and so are antennas
2 and 3 of a two-antenna job.

A job's packet length (three or five beats) and its RE length (one or two
beats) follow from its antenna count. A packet or an RE of another length is
malformed and takes the error path of the Errors table.

Prior groups
------------

A job whose descriptor sets APR takes one prior group per RE on the prior
stream, in RE order, and sends extrinsic LLRs (``detection.rst``, LLRs). A
prior group is laid out exactly as the LLR group that the block sends for that
RE in that job (LLR groups below): the same count and order of LLRs, one
signed byte each, LLR ``i`` in byte ``i mod 16`` of beat ``floor(i / 16)``, in
one to three beats. The channel decoder's output for a job can therefore be
fed back as it is. Bytes past the group's LLRs are ignored, and so is TKEEP,
which the port does not have. A byte of -128 counts as -127.

========  =========  ===================================================
TUSER     Bits       Meaning
========  =========  ===================================================
start     [0]        First beat of a job
tag       [8:1]      Job tag, checked when start is set
========  =========  ===================================================

TLAST marks the last beat of the job's last group. Jobs without priors send
nothing on this stream and never wait on it, so an integration that ties
``i_apr_tvalid`` low keeps the behaviour of release 1.2.

A prior group of an SFBC job holds the priors of the symbol that the RE sends
(``x1`` on even REs, ``x2`` on odd REs). A multi-user group holds the wanted
layer's. An RE whose received vector is taken waits for its whole prior group,
so ``LAT`` still counts from the RX handshake. The aligner holds up to three
prior groups ahead of the RE that uses them, which sustains three beats per
RE at full rate from a source that presents a beat every cycle. When those
groups are held, the prior input waits for admission, and admission waits for
the output, so a prior source must never hold ``i_llr_tready`` low while it
waits for its own prior beats to be taken. A decoder that feeds its output
back as priors must therefore drain its LLR input independently of its prior
output, or the two streams wait on each other (design review P5).

LLR groups
----------

Each RE gives one LLR group of ``n`` LLRs, one byte each, at most 40. The LLRs
are in transmitted layer order, each layer's bits ``b0, b1, ...`` in the order
of 38.211 section 5.1. A positive LLR means bit 0. LLR ``i`` is in byte
``i mod 16`` (``tdata[8j+7:8j]`` for byte ``j``) of beat ``floor(i / 16)``, and
TKEEP marks the bytes that hold an LLR:

=========  =====  =========================================================
LLRs       Beats  TKEEP of beats 0, 1 and 2
=========  =====  =========================================================
1 to 16    1      bytes ``0 ... n-1``
17 to 32   2      all 16 bytes, then bytes ``0 ... n-17``
33 to 40   3      all 16 bytes twice, then bytes ``0 ... n-33``
=========  =====  =========================================================

============================  ================================================
Mode                          LLRs per RE
============================  ================================================
Single-user, rank ``r``       ``Qm`` of layers ``0 ... r-1``, in layer order
Multi-user                    ``Qm`` of the wanted layer only
SFBC                          ``Qm`` of layer 0's modulation: ``x1`` on even
                              REs, ``x2`` on odd REs
============================  ================================================

``Qm`` is 10 for 1024-QAM. Only a single-user rank-4 RE with more than 32 bits
in all needs three beats. For example 1024-QAM on layer 0 and 256-QAM on
layers 1 to 3 gives 34 LLRs, and the third beat has TKEEP 0x0003. A rank-4 RE
with 1024-QAM on every layer gives 40 LLRs (TKEEP 0xFFFF, 0xFFFF, 0x00FF). A
multi-user RE with a 1024-QAM wanted layer gives 10 LLRs in one beat.

========  =========  ===================================================
TUSER     Bits       Meaning
========  =========  ===================================================
tag       [7:0]      Job tag
re        [23:8]     RE index within the job, from 0
eog       [24]       Last beat of the RE's group
error     [25]       The group was affected by an input error
flush     [26]       The beat closes a packet cut by a flush
========  =========  ===================================================

TLAST is set on the last beat of a job's last group, and on the closing beat
after a flush. Groups leave in the order their REs were taken, and jobs in the
order they were committed.

Jobs and framing
----------------

A job is framed by count: ``RE_COUNT`` REs on the RX stream,
``ceil(RE_COUNT / GROUP_SIZE)`` groups on the channel stream and, for a job
with priors, ``RE_COUNT`` prior groups on the prior stream. RE ``i`` uses
channel group ``floor(i / GROUP_SIZE)`` and prior group ``i``. The start flag,
the tag, TLAST and the end flag are checks. Each input holds a queue of the
committed jobs whose data it has not started, in commit order. The prior
input's queue holds only the jobs with priors.

An input that expects a job start treats a beat as follows.

=============================================  =======================================
Beat                                           Action
=============================================  =======================================
Start flag, tag of the oldest queued job       The job starts with this beat
Start flag, tag of a later queued job          Every job ahead of it ends with an
                                               error, then this job starts
Start flag, tag of no queued job, queue        Error flag, and a run begins with this
not empty                                      beat. A late start (below) is dropped
                                               instead, and so is a quiet start on the
                                               prior input, without the error flag
Start flag and the queue is empty              Not taken until a job is committed,
                                               unless taken into the hold register
No start flag, queue not empty                 Error flag, and a run begins with this
                                               beat
No start flag, queue empty                     Dropped
=============================================  =======================================

Inside a job, a beat with the start flag ends the job in progress with an error
and is then handled as above. After reset or a flush each input is expecting a
job start.

A run is a sequence of beats without a start of their own, which the input
frames against the oldest queued job, because that job's start flag may have
been lost or its tag damaged. Each input has an end mark: TLAST on the RX and
prior inputs, and on the channel input the TLAST of a packet whose first beat
has the end flag. A job's length is its REs on the RX input (two beats each at
eight antennas), its groups on the channel input (one packet each, a packet
ending at TLAST) and its prior beats on the prior input. A run lasts through
the end mark or up to a beat with the start flag, which is not part of the run
and is then handled by the table.

A run whose end mark is the beat that completes the oldest queued job's length
was that job's. The job ends as a skipped job does: the RX input gives it one
fill RE at index 0, and the channel and prior inputs give it zero groups,
flagged. Any other run is dropped, and the job keeps waiting for its start.
For example, when the first RX beat of a four-RE job lacks the start flag and
its fourth beat has TLAST, the four beats are a run, and the job ends with one
fill RE. Two beats without the start flag ahead of a job's own start are a run
that the start ends, so they are dropped, RX_START is set, and the job starts as
usual. The rest of a job behind a spurious TLAST is a run that ends the next
job only when its length matches that job's exactly.

Each input marks the tag of a job that it passes without the job's own start,
that is a job skipped or ended by a run, because that start may still come. A
start that names a later queued job also marks the job that it starts, because
its tag may be a damaged one and that job's own start may follow. When a start
names the oldest queued job and no job was skipped for it, the input clears
every mark as it starts that job, because a source that keeps the order of the
jobs sends no earlier job's start after that. A late start is a start whose tag is marked while no
queued job has that tag. It opens a job that the input has already passed, so
it raises the error with its own tag, clears the mark and is dropped, and a
silent drop follows. Otherwise each such job would take the next job's place in
turn. Any other start of no queued job begins a run, also one whose tag is that
of a job the input passed with its own start, so a damaged tag that names an
earlier job still lets its job end from its own beats. A tag has at most one
mark (on the prior input a late or a quiet mark, below), and a new mark
replaces the old one. There is a mark for each of the 256 tags, so the marks
hold however many jobs pass without their own starts. Reset clears the marks,
and a flush keeps them.

The checks tell jobs apart only by their tags. With repeated tags a lost or
damaged start can give one job the beats of another, and so can a prior stream
that lags behind the RX stream while a later job with priors has the tag of
an earlier one whose prior beats are still to come. A job sent twice begins a
run with its second start, which ends the oldest queued job when the lengths
match. A damaged start tag that lands on a marked tag is taken as a late start,
so its job waits for a later job's start or a flush. That takes two faults on
the input, such as a lost start just before it.

Some beats are dropped silently. They set no error bit and never end a job, and
a silent drop lasts through the end mark or up to a start, whichever comes
first. One follows RX_LONG, APR_LONG, CH_END_MISSING, RX_HALF, a late start,
a quiet start on the prior input (below), and a flush that cut partial input
(Reset and flush). It starts after the beat
that causes it, and none starts when that beat carries the end mark. The extra
beats of a long channel packet are dropped silently through its TLAST or up to
a start. Beats without the start flag that come while no job is queued are
always dropped silently.

The start error (RX_START, CH_START or APR_START) is raised on the first beat
of a run with the oldest queued job's tag, on a late start with its own tag,
and for each skipped job with that job's own tag. A run that ends a job raises
nothing more. The beats of a run and the beats dropped silently set no other
error bit.

A job's descriptor must have left the shadow (SHADOW_PENDING clear after its
commit) before its first beat is presented on either input. A start that comes
earlier matches no queued job and begins a run while another job is queued. A
start that waits on an input with the queue empty is taken once its job is
copied into a context, which can be before the COMMIT write's response is
handshaken.

The channel input takes at most one beat every two cycles. The RX input takes
the one beat of a two- or four-antenna RE, and the second beat of an
eight-antenna RE, only in an admission cycle, at most one every three cycles.
It takes the first beat of an eight-antenna RE in a cycle of its own choosing
while it holds no first beat, so it takes at most two beats every three
cycles.

The RX input raises its ready for such a first beat before it can see the beat,
whenever no first beat is held and an eight-antenna job is in progress or is
the oldest job queued on the RX input. At full rate that is the cycle after the
previous RE's handshake. Whatever beat is presented then is taken into the hold
register and judged from there by the rules of this section, as if it were
still on the port. A start beat can be taken this way when it cuts an
eight-antenna job or names a job behind an eight-antenna one. It then stays in
the register until it is judged, also while the queue is empty. When it starts
a two- or four-antenna job, that job's RE 0 is admitted from the register
without a handshake of its own, and its latency counts from its slot (see
Admission and latency).

A job that ends with an error on the RX stream before all its REs were taken
gets one fill RE: an RE slot with the next RE index, no received data, the job's
last-RE mark and the error flag. It produces one LLR group with the error flag
and TLAST, so every committed job ends with TLAST on the output. It is admitted
as an RE of that index would be, without priors, so it waits for that index's
channel group. The detection of a fill RE is defined in ``detection.rst``.

A job whose channel groups end early is given all-zero channel groups for the
rest, flagged, so that its REs still find their groups. The group that carries
an early end flag is used as sent and is not flagged. A job whose REs end early
has its remaining channel groups discarded, including any already taken.

The channel input still frames and checks the packets it discards, up to the
job's last group or the next job start, exactly as the packets it keeps. They
raise CH_SHORT, CH_LONG, CH_END_EARLY and CH_END_MISSING as usual, so the error
bits do not depend on when the RX stream ended. A discarded packet is taken at
the input's normal rate and never waits for room in the factorization store.
For example, when RX TLAST comes on RE 1 of a 40-RE job in groups of 1 and the
packet of group 30 has two beats, ERR_STATUS gets both RX_SHORT and CH_SHORT.

A channel packet's start flag, end flag and tag are read from its first beat. A
beat with the start flag ends a packet in progress, which then counts as a short
packet (missing beats zero, group flagged, CH_SHORT), and the start is handled
as a start inside a job, or as the next job's start when the packet was the
job's last group. A fill RE at an even position of an SFBC job is detected
alone and flagged, without SFBC_LONE.

The prior input frames and checks its stream as the channel input does, with
a group of one to three beats in place of a packet. It decides each group of
a job in RE order: taken whole, or replaced by zero priors and flagged. A
group is replaced when the stream ended the job early (TLAST before the job's
last beat, APR_SHORT), when a start cut the job (APR_CUT) or when a start named
a later job and so skipped this one (APR_START). A group replaced this way sets
the error flag of its RE's LLR group. A job without its TLAST on its last beat
keeps every group, and a silent drop follows (APR_LONG). Runs, late starts and
silent drops work as on the other inputs, against the queue of jobs with
priors, so a run completes a job's length at its last prior beat. When the
RX stream ends a job with priors early, the groups already held for it are
dropped, and the job's remaining prior beats are framed, checked and discarded
up to its last beat or the next start, as the channel input discards its
packets. Only the prior errors that they show are raised. A job stays on the
prior input's queue until that input has passed it or it leaves by the rule
below, also when its context is freed earlier. A fill RE has zero priors.

The prior input's queue holds up to sixteen jobs. The twelve contexts bound the
queued jobs that the RX input has not ended, so when a job with priors is
copied into a context while the queue holds sixteen, the oldest queued job is
one that the RX input has ended. Unless a run ends that job in the same cycle,
it leaves the queue without being passed, and its tag gets a quiet mark. A
start taken in the cycle of that copy is judged after it, against the queue
without the job that left. A quiet start is a start whose tag has the
quiet mark while no queued job has that tag. It raises no error, clears the
mark and is dropped, and a silent drop follows, so the job's beats are
discarded without being framed or checked. A run framed against a job that
leaves the queue this way goes on to its end mark and ends no job. The prior
stream can therefore lag the RX stream by any number of jobs that the RX input
has ended.

The prior input takes at most one beat per cycle. Its ready is registered and
does not look at the beat, so a beat is judged in the cycle it is taken. A
beat that can't be used yet is taken into a hold register of one beat and the
ready then stays low until it is used: a start inside a job, a start that
skips queued jobs, a start while no job with priors is queued (it waits there
until one is committed), a group's first beat while three whole groups are
held, a start that ends a run, and any beat that comes while the zero groups of
an ended job are still being written. A group counts as whole in the cycle after its last beat is taken, and
its RE can be admitted two cycles after that handshake at the earliest. The
input can therefore run at most three groups and one beat ahead of admission.
Groups replaced by zeros after a cut or a skip are written one per cycle while
there is room. Note that a job with priors whose prior beats are never sent,
and that no later start skips, waits for them like any missing input.

Errors
------

Every row sets its bit in ``ERR_STATUS``. The beats and groups named as flagged
carry the error flag on the output: a fill RE's group, the group of an RE whose
channel group was flagged, the last RE of a job whose RX stream ended early, a
lone SFBC RE, and an RE whose prior group was replaced by zeros. An SFBC even
RE whose odd RE is a fill RE is not flagged.

=============================  =================================================  ============
Case                           Action                                             Bit
=============================  =================================================  ============
Descriptor fails a check       Commit refused with SLVERR, no job                 DESC
Descriptor write or commit     SLVERR, write ignored                              BUSY
while the shadow is pending
RX TLAST before the RE count   The job ends at that RE, whose group is flagged.   RX_SHORT
                               Its remaining channel groups are discarded
No RX TLAST at the RE count    The job ends at the RE count. Later beats are      RX_LONG
                               dropped silently through TLAST or up to a start
RX start missing, or tag of    See the framing table. A job that ended before     RX_START
no queued job                  all its REs gets a fill RE
RX start inside a job          The job ends, with a fill RE                       JOB_CUT
Channel packet under 3 beats   Missing beats read as zero, group flagged          CH_SHORT
(5 at eight antennas)
Channel packet over 3 beats    Extra beats dropped through TLAST or up to a       CH_LONG
(5 at eight antennas)          start, which is then handled as a start, group
                               flagged
Channel start missing, or tag  See the framing table. A job skipped or ended by   CH_START
of no queued job               a run gets zero groups, flagged
End flag before the last       Remaining groups all-zero, flagged                 CH_END_EARLY
group, or start inside a job
No end flag on the last group  Later beats dropped silently through the end       CH_END_MISSING
                               mark or up to a start, the group flagged
SFBC job ends on an even RE    That RE is detected alone, its group flagged       SFBC_LONE
Eight-antenna RE of the wrong  The job ends with a fill RE at that RE's index.    RX_HALF
length (see below)             The RE's beats are dropped, and later beats
                               silently through TLAST or up to a start
Prior TLAST before the job's   The group that holds the TLAST beat, also when     APR_SHORT
last beat                      that beat completes it, and the job's later
                               groups are zero priors, flagged
No prior TLAST on the job's    Later beats dropped silently through TLAST or up   APR_LONG
last beat                      to a start
Prior start missing, or tag    See the framing table. A job skipped or ended by   APR_START
of no queued job               a run gets zero priors, flagged
Prior start inside a job       The group in progress and the job's later groups   APR_CUT
                               are zero priors, flagged
=============================  =================================================  ============

In an eight-antenna job the RX input reads the half flag on every beat without
the start flag. An RE has the wrong length when

* a beat expected to be a first beat has the half flag (a lost first half or
  an extra second half), or
* a beat expected to be a second beat has neither the half flag nor the start
  flag (a lost second half or an extra first half), or
* a first beat has TLAST.

A start beat where a second beat is expected ends the job with JOB_CUT, as a
start inside any job does, and the held first beat is dropped. A half flag on
a beat after the job has ended is a beat without a start flag (framing table).
For example, when RE 3 of a 12-RE eight-antenna job is sent as one beat, RE 4's
first beat arrives where RE 3's second beat is expected. The job ends with a
fill RE at index 3, RX_HALF is set, and the rest of the job's beats are dropped
without a further error. REs 0 to 2 are detected as usual.

Rank-deficient and all-zero channels, saturated samples and tiny noise variances
are normal inputs. The arithmetic saturates and the LLRs clip.

Admission and latency
---------------------

The block takes at most one RE per slot of three cycles. It raises
``o_rx_tready`` for one cycle when the RE's group is factored and loaded for
rotation, its job is active, an output buffer entry is free, the output is
on schedule (see Output schedule) and, in a job with priors, the RE's whole
prior group is held or has been replaced by zeros. The RX handshake is the admission, and for
an eight-antenna RE it is the handshake of the second beat. Both input
readies are registered inside the block and then gated at the port with the
reset and the flush, so neither is high in a flush cycle, the first one
included.

With the output not back-pressured, the last beat of every RE's LLR group is
transferred exactly ``LAT = 137`` cycles after the RE's handshake (the beat's
handshake cycle minus the RE's handshake cycle), in every mode. A group of
``r`` beats presents its first beat ``LAT - r + 1`` cycles after the handshake,
never earlier, and its beats follow in consecutive cycles. A rank-4 job of
40-LLR groups admitted in every slot therefore sends three beats in every three
cycles, with TVALID high throughout. The one exception is an SFBC pair whose
odd RE is taken later than the slot after the even RE. The even RE's group then
leaves ``LAT - 3`` cycles after the odd RE's handshake, because its LLRs depend
on the odd RE, and the odd RE keeps ``LAT``. The other exception is an RE 0
admitted from the hold register (Jobs and framing). It has no handshake in its
slot, and its last beat is transferred ``LAT`` cycles after the first cycle of
that slot, which comes at least two cycles after the start beat's handshake.

A channel group is usable at most 200 cycles after its last beat is taken, and
the QR unit takes a new group every 18 cycles. The factorization store holds 16
groups, so the channel stream may run up to 16 groups ahead of the REs.

The block runs at one RE per slot, with ``i_llr_tready`` held high, at every
antenna count when three conditions hold:

* the average group size is at least six REs, so that the QR rate keeps up,
* the jobs are at least 12 REs long, so that the twelve job contexts keep up.
  A context lives from its copy until its job's last group is written to the
  output buffer, about ``112 + 3N + LAT`` cycles for a job of ``N`` REs at
  eight antennas and a few cycles less at two and four, and twelve contexts
  cover ``36N`` cycles of back-to-back jobs. At ``N = 12`` that leaves about
  140 cycles to spare, so the figure also holds for a ``LAT`` of up to 160,
* no two groups of one RE follow each other, so that the records load in time,
* in a job with priors, the prior source presents its beats at least as fast
  as the RE's LLR beats leave, one to three per slot. Three beats per slot
  need a beat in every cycle.

The last condition comes from the factorization store, whose read port moves
one 512-bit word per cycle. A record is three words, so the rotation unit can
load one record per slot, which is just what a run of groups of one RE needs,
and each record that the QR unit writes during such a run costs the run one
slot. A group of one RE next to a longer group costs no slot, because the three
record buffers are loaded ahead. The short last group of a 13-RE job in groups
of 2 is an example.

For example, a job in groups of one RE whose records are all in the store is
admitted in every slot, one RE per 3.0 cycles, as long as the QR unit writes no
record. While the QR unit writes a record every 18 cycles it takes five REs per
18 cycles, and once the store is empty it runs at the QR rate, one RE per 18
cycles.

Output schedule
---------------

A group of ``r`` beats uses ``r`` of the three output cycles of its slot and
leaves ``3 - r`` free. A beat that waits for ``i_llr_tready`` delays every later
beat until free cycles take the delay up, and a run of three-beat groups has
none. The controller keeps a lag count in cycles of the refused beats that the
free cycles of the slots since have not yet matched:

* every cycle with ``o_llr_tvalid`` high and ``i_llr_tready`` low (a refused
  beat) adds 1,
* every slot subtracts its free cycles, 3 for a slot in which no RE is admitted
  and ``3 - r`` for one that admits an RE of ``r`` beats (a fill RE counts with
  the beats of its job), but never takes the count below 0,
* reset and every flush cycle clear it.

An RE of ``r`` beats is admitted only while the lag count is at most
``3 - r``: 2 for one-beat groups, 1 for two-beat groups and 0 for three-beat
groups. A job's ``r`` is the same for all its REs (LLR groups above), so a fill
RE follows the same rule. A refused beat therefore costs a three-beat job at
most one admission slot, and a one- or two-beat job loses a slot only when
refused beats come faster than its free cycles take them up. The free cycles
of the slots admitted after a refusal reach the output ahead of the groups
admitted with them and take up the delay. The count does not bound how far the
output falls behind its schedule. When refused beats keep pace with the free
cycles, for example a one-beat job behind three-beat groups with
``i_llr_tready`` high in one cycle of three, REs are admitted in every slot,
leave later than ``LAT``, and the output buffer can fill, at which point its
credits hold admission back.

The count sees the stream through registers, so an RE can still be admitted
in the first cycles after a refused beat, and it may leave late. Every RE whose
handshake comes at least 3 cycles after the last refused beat has its last beat
transferred exactly ``LAT`` cycles after its handshake, unless another beat is
refused before that. The figure is 3 because a beat refused in cycle ``s``
reaches the admission decision in cycle ``s + 2``, which is the decision for a
handshake in ``s + 3``.

For example, take a stream of 40-LLR groups with ``i_llr_tready`` low in one
cycle. The lag count becomes 1, the first slot that sees it admits nothing,
and the count returns to 0. The REs admitted before that slot leave up to one
cycle late, and every RE admitted after it leaves at ``LAT`` again. A stream
of 16-LLR groups (one beat) under the same refusal admits in every slot. Its
next slot admits with the count at 1 and takes it to 0.

Registers
---------

Registers are 32 bits wide at byte addresses in a 4 KiB window. Writes honour
WSTRB per byte. Reads and writes to an address not in the table get SLVERR, and
reads of it return 0. Fields not in the table read 0 and ignore writes.

=========  ===============  ======  ================================================
Address    Name             Access  Contents
=========  ===============  ======  ================================================
0x000      ID               RO      0x4C435731
0x004      VERSION          RO      0x00010300
0x008      CTRL             RW      [0] FLUSH: write 1 to flush, reads 1 until done
0x00C      STATUS           RO      [0] SHADOW_PENDING, [1] FLUSHING, [2] BUSY,
                                    a context in use or an RE in the pipeline,
                                    [7:4] contexts in use, 0 to 12
0x010      IRQ_STATUS       W1C     [0] JOB_DONE, [1] SHADOW_FREE, [2] ERROR,
                                    [3] FLUSH_DONE
0x014      IRQ_ENABLE       RW      Same bits as IRQ_STATUS, reset 0
0x018      ERR_STATUS       W1C     One sticky bit per error, see below
0x01C      ERR_JOB          RO      [7:0] tag of the first error's job, [31] valid
0x020      DONE_JOB         RO      [7:0] tag of the last finished job,
                                    [31:16] count of finished jobs, wrapping
0x040      DESC_CFG         RW      Mode, rank, antennas, wanted layer, tag,
                                    modulations
0x044      DESC_SIZE        RW      [15:0] RE_COUNT, [23:16] GROUP_SIZE
0x048      DESC_LLR         RW      [15:0] LLR_SCALE, [22:16] LLR_CLIP
0x050      DESC_L_QPSK      RW      L entries 0 and 1
0x054      DESC_L_QAM16     RW      L entries 0 to 3
0x058      DESC_L_QAM64     RW      L entries 0 to 3, then 4 to 7 at 0x05C
0x060      DESC_L_QAM256    RW      L entries 0 to 3, then 4 to 15 at 0x064,
                                    0x068 and 0x06C
0x070      COMMIT           WO      [0] write 1 to commit the descriptor
0x080      DESC_L_QAM1024   RW      L entries 0 to 3, then 4 to 31 at 0x084 to
                                    0x09C
=========  ===============  ======  ================================================

Each L register holds four entries of 5 bits. Register ``r`` of a vector (at
its first address plus ``4r``) holds entry ``4r + i`` at bits ``[8i+4:8i]``.
The descriptor registers reset to a single-user rank-1 QPSK job with the
default L vectors of ``detection.rst``, DESC_L_QAM1024 included.

=============  =======  ============  ===========================================
DESC_CFG       Bits     Reset         Meaning
=============  =======  ============  ===========================================
MODE           [1:0]    0             0 single-user, 1 multi-user, 2 SFBC
RANK           [3:2]    0             Rank minus one
ANT2           [4]      0             1: two receive antennas
ANT8           [5]      0             1: eight receive antennas
WANTED         [7:6]    0             Wanted layer in multi-user mode
TAG            [15:8]   0             Job tag
MOD0 to MOD3   [23:16]  0             Bits 1 and 0 of each layer's modulation
                                      code, two bits per layer, layer 0 lowest
MODX           [27:24]  0             Bit 2 of the modulation code, bit
                                      ``24 + n`` for layer ``n``
APR            [28]     0             1: the job takes priors and sends
                                      extrinsic LLRs
=============  =======  ============  ===========================================

Layer ``n``'s modulation code is ``{MODX[n], MOD[n]}``. MODX resets to 0, so
software that never writes it selects codes 0 to 3 with the MOD fields alone.

====  ==========
Code  Modulation
====  ==========
0     QPSK
1     16-QAM
2     64-QAM
3     256-QAM
4     1024-QAM
5-7   Refused at commit
====  ==========

DESC_SIZE resets to 1 RE in groups of 1, and DESC_LLR to scale 0x0100 (1.0)
and clip 127.

==============  =====
ERR_STATUS      Bit
==============  =====
DESC            0
BUSY            1
RX_SHORT        2
RX_LONG         3
RX_START        4
CH_SHORT        5
CH_LONG         6
CH_START        7
CH_END_EARLY    8
CH_END_MISSING  9
SFBC_LONE       10
JOB_CUT         11
RX_HALF         12
APR_SHORT       13
APR_LONG        14
APR_START       15
APR_CUT         16
==============  =====

Commit
------

A write of 1 to COMMIT checks the descriptor. It is refused, with SLVERR and
the DESC error, when:

* MODE is 3, or
* RE_COUNT or GROUP_SIZE is 0, or LLR_CLIP is 0, or
* ANT2 is set and the rank is above 2, or
* ANT2 and ANT8 are both set, or
* the job is multi-user with rank 1 or with WANTED not below the rank, or
* the job is SFBC with a rank other than 2, an odd GROUP_SIZE or an odd
  RE_COUNT, or
* a layer's modulation code is 5, 6 or 7, or
* an L vector has an entry above ``P``, a sum above 24 or a zero entry 0.

Every layer's modulation code and all five L vectors are checked, used by the
job or not. For 1024-QAM ``P`` is 32, which a 5-bit entry can't exceed. An
accepted descriptor sets SHADOW_PENDING and is copied into a free job context,
at the earliest in the cycle after the commit. The copy clears SHADOW_PENDING
and sets SHADOW_FREE. The descriptor registers keep their values, so the next
job only writes what differs. While SHADOW_PENDING is set, every write to a
descriptor register or to COMMIT gets SLVERR, changes nothing and sets the BUSY
error.

A context is freed when its job's last LLR group is written to the output
buffer. That sets JOB_DONE, updates DONE_JOB and copies a pending descriptor.
There are twelve contexts. While all twelve hold jobs, an accepted descriptor
stays in the shadow with SHADOW_PENDING set, so the next descriptor write gets
SLVERR and the BUSY error, until a job is done and frees a context.

Requests that meet
------------------

In the flush rows, W is the cycle of the FLUSH write's last handshake, so the
flush runs in cycles W+1 to W+8 (see Reset and flush).

===========================================  =======================================
Case                                         Outcome
===========================================  =======================================
Read and write of one address in one cycle   The read returns the value before the
                                             write
W1C of a bit in the cycle hardware sets it   The bit stays set
Two error events in one cycle                Both bits set. ERR_JOB takes the tag of
                                             the lower bit when it was not valid
Commit while SHADOW_PENDING                  SLVERR, BUSY error, no effect
Descriptor write or COMMIT shortly after     SLVERR and the BUSY error if
an accepted commit                           SHADOW_PENDING is set in the cycle in
                                             which the write takes effect (one cycle
                                             after its last handshake), else
                                             written. See the example below
Job done and commit in one cycle             The freed context is free for the copy
                                             in the next cycle
FLUSH written while a flush runs             Cannot happen, because the port is
                                             closed
Read of CTRL or STATUS with its handshake    Returns FLUSH and FLUSHING set, because
in W                                         the flush takes effect first. This is
                                             the only read that sees FLUSH at 1
Read of STATUS with its handshake in W       SHADOW_PENDING reads 0, because the
                                             flush drops the pending descriptor at
                                             the end of W. The contexts in use and
                                             BUSY read their values after W, a copy
                                             or a retired job in W included. The
                                             contexts are cleared in W+1
A job's last LLR group written to the        The job is done. JOB_DONE and
output buffer in W                           DONE_JOB are updated as outside a
                                             flush, and both read so when the port
                                             opens in W+9. The group itself is
                                             cleared with the output buffer
A job's last LLR group due in the output     The flush drops the group, and the job
buffer in W+1 or later                       is not counted as done. JOB_DONE and
                                             DONE_JOB do not change for it
LLR beat first presented in the cycle of     The beat stays until taken, as one
the FLUSH write's last handshake or in the   presented before the write. Later in the
flush's first cycle                          flush no new beat is presented
===========================================  =======================================

For example, take a COMMIT whose last handshake is in cycle C, with a context
free. It takes effect in C+1, SHADOW_PENDING is set in C+2, the descriptor is
copied in C+2 and SHADOW_PENDING is clear from C+3. A descriptor write whose
last handshake is in C+1 takes effect in C+2 and gets SLVERR. One whose last
handshake is in C+2 or later is written. The rule is the one a STATUS read
handshaken in the same cycle as the write would see.

The write address and write data channels are independent. A request takes
effect exactly one cycle after its last handshake (the later of AW and W for a
write), so requests act in handshake order, and a read and a write whose
handshakes share a cycle read the old value. A channel is ready only when its
response has room, so nothing waits after a handshake. Responses come in order.

Address bits [1:0] are not decoded. Writes to read-only registers are ignored
with OKAY, and COMMIT reads 0. A COMMIT write without bit 0 (or with WSTRB[0]
clear) does nothing and gets OKAY. The BUSY refusal of a write while
SHADOW_PENDING is set (see Commit) does not depend on its data or strobes.

DESC and BUSY errors record the shadow's TAG in ERR_JOB. When a W1C clears every
ERR_STATUS bit in the cycle a new error arrives, ERR_JOB takes the new error's
tag. ERR_JOB reads 0 while ERR_STATUS is zero. ERR_JOB keeps its tag until
ERR_STATUS is zero. ERROR is set on every error
event, also one whose bit is already set.

The controller copies a pending descriptor in the first cycle in which
SHADOW_PENDING is set and a context is free, taking the lowest free context, and
never during a flush. With X the cycle in which a job's last group is written
to the output buffer, a read that takes effect in X+1 sees its context freed,
and one that takes effect in X+2 also sees JOB_DONE and DONE_JOB updated.

``o_irq`` is high while any bit of ``IRQ_STATUS & IRQ_ENABLE`` is set.

Reset and flush
---------------

Reset returns every register and every piece of control state to its reset
value. While ``i_rst_n`` is low and in the cycle after it rises, no port accepts
a transfer, and ``o_llr_tvalid`` and ``o_irq`` are low. A request presented in
the first cycle after reset is taken in a later cycle.

A flush is a write of 1 to CTRL.FLUSH. It clears the pipeline, the job contexts,
every input's job queue, a pending commit, the SFBC pair store, partial input and
the output buffer, and keeps the registers, the sticky status and the inputs'
marks (Jobs and framing). A source must drop the beats of the jobs committed
before the flush that it has not yet sent, the prior source its whole backlog
included. Such beats that still come after the flush name no queued job, and
while a new job is queued they form runs that end it when the lengths match. With W the cycle of the write's last
handshake, the flush runs in cycles W+1 to W+8, during which no input stream and
no AXI4-Lite channel accepts a transfer. A beat already presented on the LLR
stream stays until it is taken. A group with a beat on the bus when the flush
starts ends with that beat, and its later beats are never sent. This includes a
beat that is presented for the first time in W+1, because the output register
loaded it at the end of W, before the flush. It is held until taken like any
other. If the packet of the job at the output is still open after that (its
TLAST not yet sent), one closing beat follows, at the earliest after the
flush's 8 cycles, with TDATA and TKEEP zero, TLAST, the flush flag, the job's
tag, RE index 0 and the end-of-group and error flags clear. FLUSH_DONE is set
in the flush's last cycle, so it can be read as soon as the port opens again,
nine cycles after the FLUSH write's last handshake. A flush drops a pending
descriptor without setting SHADOW_FREE. A descriptor copied in the FLUSH
write's own cycle does set SHADOW_FREE, and the flush then clears its context.

The output credits are reloaded in every flush cycle from the number of free
output buffer entries, counting an entry whose group's last beat leaves in that
cycle. The value loaded in W+8 is the one admission starts from in W+9, so a
beat held on the bus through the flush keeps its entry's credit until it is
taken. After a reset or a flush each input expects a job start and drops what
it receives by the rules of Jobs and framing. A flush that finds an input
inside a job, a run or a silent drop, or with a beat in its hold register,
leaves it in a silent drop, so the rest of a cut job is dropped without an
error. An eight-antenna RE whose first beat was taken before the reset or the
flush is dropped whole. A start beat held in the register is dropped as
well. A prior group of which some beats were taken is
dropped whole, together with the groups held for later REs.
