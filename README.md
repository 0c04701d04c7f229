# Longclaw-MIMO

Longclaw-MIMO is a soft-output MIMO detector for a 5G NR and LTE modem, for up
to four layers on two, four or eight receive antennas. It takes received
vectors and channel estimates on two AXI4-Stream inputs, factors each channel
group with a sorted QR, runs a fixed-complexity tree search with
counter-hypotheses per resource element (RE), and sends 8-bit max-log LLRs on an
AXI4-Stream output, one RE every three cycles at a constant latency. Software
configures jobs through an AXI4-Lite register window. The design is
SystemVerilog on one clock and targets ASAP7 at 400 MHz.

This is release 1.3, which the VERSION register reads as 0x00010300. It adds
iterative detection: a job can take one group of a priori LLRs per RE from the
channel decoder on a third AXI4-Stream input and then sends extrinsic LLRs, in
every mode, at every antenna count and with every modulation. The prior bytes
are converted into metric units per group and added as penalties wherever a
candidate's distances are added, and the bit's own prior is taken out of its
metric difference before the scaling (`doc/detection.rst`, Priors and LLRs).
Release 1.3 also chooses the PED shift per group from the LLR factor, widens
the metrics to 28 bits, the distances to 21 and R to 17, and lets a weak column
keep up to seven more bits. That closes the accuracy miss of a multi-user
1024-QAM wanted layer below strong QPSK interferers, and it changes the LLR
values of every mode within the accuracy and BER targets. Jobs without priors
never wait on the new input, so an integration of 1.2 that ties its TVALID low
keeps working, and so does 1.2 software, which never sets the new DESC_CFG bit.
The job contexts grew from eight to twelve after release 1.2, so back-to-back
jobs of 12 REs run at one RE every three cycles at every antenna count. After
release 1.3 a job whose start beat is lost or damaged ends from its own beats
on each input, where it used to wait for a later job's start, and the prior
stream may lag the RX stream by any number of jobs that the RX input has ended
(Features).

One target of the release is missed, and the known issues at the end list it
with what the runs did not show: the a posteriori BER of 4x4 16-QAM with priors
at a mutual information of 0.5 is 1.13 dB from max-log MAP against the 1.0 dB
target, because the search below the top still slices by distance alone
(design review P6).

```
 s_axis_ch (256b) --> lcw_align --> lcw_qr --(factorization store, 16 records)--+
 s_axis_rx (128b) --> lcw_align -----------------------------------------------+--> lcw_rot
 s_axis_apr (128b) -> lcw_align (priors) ----------------------------------------+
 lcw_rot --> lcw_top --> lcw_lower x3 --> lcw_chyp --> lcw_llr --> lcw_pack --> m_axis_llr (128b)
 s_axil <--> lcw_regs <--> lcw_ctrl (contexts, credits, output schedule, slot line, flush)
```

## Features

- Single-user spatial multiplexing at rank 1 to 4, multi-user detection with the
  wanted layer on top of the tree, LTE SFBC with two transmit ports, and 2x2
  operation, chosen per job.
- Two, four or eight receive antennas per job (DESC_CFG bits ANT2 and ANT8). An
  eight-antenna RE is two beats on the 128-bit RX stream, the second marked by a
  TUSER half flag that the aligner checks on every beat, and an eight-antenna
  channel group is five beats on the 256-bit channel stream
  (`doc/interface.rst`, Received vectors and Channel groups). A lost or extra
  half RE ends the job through the error path with the RX_HALF error.
- QPSK, 16-QAM, 64-QAM, 256-QAM and 1024-QAM, per layer and mixed freely. The
  1024-QAM code sits in a register field that reads 0 for a 1.0 driver
  (`doc/interface.rst`, Registers).
- Sorted QR of the real-valued channel over eight-entry columns with a per-job
  ordering rule, an inverse square root from a seed table and two Newton
  steps, one group every 18 cycles at every antenna count, and a 16-record
  factorization store of 512-bit words, three words a record. Each column is
  scaled with up to seven bits more than the group's common shift, so a weak
  column beside a strong one keeps its precision. The QR unit also forms each
  group's LLR factor, PED shift and prior weight.
- Each part of the rotated vector is clamped to a bound from R and the
  modulations, which keeps saturated received samples from collapsing the
  LLRs. Distances saturate at 21 bits, and every squared distance is shifted
  by its group's PED shift into a 28-bit metric.
- Early-pruned fixed-complexity search with a per-parent L vector of up to 24
  candidates (32 entries for 1024-QAM), a flip path for every sent bit (up to
  40 per RE), and max-log LLRs whose sign always matches the decision (without
  priors).
- R(k,k) times every PAM level formed once per tree position and slot, and
  shared by the eight lanes of a lower stage and the ten pipelines of a
  redetection bank (`doc/design.rst`, Shared level products).
- Rank-1 maximal-ratio combining and SFBC combining by squared Euclidean
  distance over all 32 PAM values.
- Up to 40 LLRs per RE in one to three beats, sent back to back. Every slot
  credits its free beat cycles to the output lag count, and an RE of ``r``
  beats is admitted while the count is at most ``3 - r``, so one- and two-beat
  jobs lose no admission slot to sparse refusals, a three-beat job loses at
  most one per refused beat, and every RE admitted three or more cycles after
  the last refused beat leaves at LAT (`doc/interface.rst`, Output schedule).
- A priori LLRs per job (DESC_CFG bit APR) on the 128-bit prior stream, one
  group per RE laid out as the RE's LLR group, so the decoder's output can be
  fed back as it is. The aligner holds three groups ahead of admission, which
  sustains three prior beats per RE at full rate, and an RE waits for its
  whole group, so the latency is the same with and without priors. Prior
  errors (short, long, missing start or unknown tag, cut) replace the missing
  groups by zeros, flag them and set ERR_STATUS bits 13 to 16.
- Extrinsic output: the bit's own converted prior is taken out of its metric
  difference in position order, so a zero noise weight sends 0 and a job
  whose priors are all zero sends exactly the LLRs of the same job without
  priors. The conversion weight is a reciprocal from a 64-entry seed table and
  one Newton step, capped, with no divide.
- Every flip path scores a second value at its own position, whose other
  label bits follow their priors, so a sibling bit's prior cannot decide a
  bit's counter-hypothesis.
- Twelve job contexts, framing by count, and recovery from malformed, short and
  long jobs on all three inputs. A job whose start beat is lost or whose tag is
  damaged ends from its own beats: they form a run against the oldest queued
  job, and a run whose end mark completes that job's length ends it with a fill
  RE or zero groups and the input's start error. Only a start whose tag is
  marked, because the input passed that job without its own start, is dropped
  as a late start, and a start in order clears the marks. The prior input's
  queue holds sixteen jobs and lets the oldest job that the RX input has ended
  leave with a quiet mark, so its beats are dropped without an error when they
  come (`doc/interface.rst`, Jobs and framing).
- Software flush, and per-entry tags in the 64-entry output buffer.
- Clock gating of every candidate lane, re-detection lane, flip path, idle
  search stage, the lower stages' shared products, and the antenna rows 2 and 3
  and 4 to 7 of the QR and rotation units, set per RE or group from its own job
  context, with no change to the schedule. The antenna count, on ungated
  registers, forces unused rows to zero at every sum (`doc/design.rst`, Clock
  gating). 1,153 gates, 318 of them on the prior path.
- A scan test enable input (`i_test_en`) that holds every clock gate open,
  with the same outputs as in functional operation.
- Every output between units comes straight from a register, so the units are
  laid out one by one from one set of constraints (`doc/design.rst`, Unit
  boundaries).

The release contains ten units: the register and job unit (`lcw_regs`), the
pipeline controller (`lcw_ctrl`), the input aligner (`lcw_align`), the sorted
QR unit with its factorization store (`lcw_qr`), the rotation unit
(`lcw_rot`), the top stage (`lcw_top`), three lower stages (`lcw_lower`), the
counter-hypothesis unit (`lcw_chyp`), the LLR unit with the rank-1 and SFBC
combining paths (`lcw_llr`) and the output packer (`lcw_pack`). Release 1.3
changes the register unit and the aligner for the prior stream, and the QR,
rotation, top, lower, counter-hypothesis and LLR units for the priors and the
metric scale. The controller and the packer change only through the package
(the descriptor's new bit).

The specification is in `doc/`: `interface.rst` (ports, streams, registers,
errors, reset and flush), `detection.rst` (the bit-exact arithmetic) and
`design.rst` (units and schedule). `doc/design_review.rst` lists the faults found
in the plan and the tests that cover them, and `doc/test_plan.rst` the tests.
The register header for software is `sw/lcw_regs.h`.

## Running the checks

The test command is

```
make lint test elab
```

CI runs it through `.ci/run`, followed by `make coverage formal mutants`.
A mutant recorded as equivalent is proved either by a miter of its own
(`dv/mutants/ID.sby`) or by synthesizing its module, or the enclosing module
that `dv/mutants/scopes.tsv` names, from the mutated copy and checking that
netlist against the unchanged and the mutated RTL with the equivalence
checker (`tools/README.rst`).
`make test-verilator` runs the same testbenches in Verilator. `make test` includes
a constrained-random top-level regression on fixed seeds, and `make regress
SEEDS="..."` runs it on any other seeds (`doc/test_plan.rst`). `make synth`,
`make pnr`, `make ber` and `make accuracy` run outside CI, and so do
`make netlist-test` and `make netlist-reset`, which simulate the netlist that
`make synth` leaves. `tools/README.rst` says which tool runs each step and
lists their versions. The reference model in
`dv/model/` needs the Python packages of `dv/model/requirements.txt` (NumPy and
py3gpp, both served by PyPI). py3gpp 0.6.0 maps QPSK to 256-QAM only, so the
model maps 1024-QAM with its own implementation of the 38.211 formula, and
`dv/model/check_model.py` checks that same code against py3gpp at the four
orders py3gpp has. Layout goes unit by unit from one configuration
(`syn/config.mk`) and one set of constraints (`syn/lcw_top_mimo.sdc`). Every
unit is laid out whole, at full size and with the parameters of its instance,
as the plan in `syn/syn.mk` lists. `make pnr-block` takes the whole block
through the same steps, and `make boundary` checks that every output between
units comes straight from a register (`doc/design.rst`, Unit boundaries). Both
run outside CI. `make pnr PNR_PARALLEL=3 JOBS=3` lays out three jobs at a time on
three cores each.

## Measured results

The figures come from runs on the RTL of release 1.3, each named below with
the make target that measured it. After 1.3 the input aligner's framing of
lost and damaged job starts changed twice (`doc/interface.rst`, Jobs and
framing): beats without a start of their own became runs, and then per-tag
marks of passed jobs replaced the tags of the last twelve, and the prior queue
got a bound of sixteen jobs with eviction. Later the QR unit's group ready was
formed from the admission itself, with the same function, so that the stream
inputs no longer reach it through the count's adder. `.ci/run` ran with an
empty HOME in a fresh clone of a921390 (lint, 713 of 713 test runs, elab,
coverage, formal and '76 rows: 68 killed, 7 equivalent, 1 survived (0 waived,
1 listed as known issues, 0 unwaived), 0 errors' from mutants, in 74 minutes,
with a formal limit of 1,200 s a task), and `make regress` on seeds 1001 to
1064 and 2001 to 2064 ran in the same clone. `make synth` of the whole block,
then `make pnr`, `make netlist-test` and `make netlist-reset` ran in a fresh
clone of 7b82eb5 with an empty HOME, and so did `make boundary`. `make ber`
and `make accuracy`, which ran on the model alone (the RTL matches the model
bit for bit on every top-level case), are from the 1.3 RTL.
`make pnr-block` was not run for 1.3.

| Figure | Target | Measured | Make target (test) |
| --- | --- | --- | --- |
| Admission rate, rank 4, groups of 6, L total 24 | 3 cycles per RE | 3.000 at four and at eight antennas | `make test` (`top_rate`, `top_a8_rate`) |
| Admission rate, rank 4 with 1024-QAM on every layer, groups of 6, L total 24 | 3 cycles per RE | 3.000 | `make test` (`top_q1024_rate`) |
| Admission rate, back-to-back jobs of 12 REs at four antennas, mixed and 1024-QAM | 3 cycles per RE | 3.000 and 3.000 | `make test` (`top_jobs`, `top_q1024_jobs`) |
| Admission rate, twelve back-to-back eight-antenna jobs of 12 REs in every mode | 3 cycles per RE | 3.000 | `make test` (`top_a8_jobs`) |
| Admission rate, back-to-back jobs of 12 REs in every mode with mixed modulations and 1024-QAM, at two and at four antennas | 3 cycles per RE | 3.000 and 3.000 | `make test` (`top_jobs_x2`, `top_jobs_x4`) |
| Admission rate, 72 back-to-back eight-antenna jobs of 12 REs, every context used six times | 3 cycles per RE | 3.000 | `make test` (`top_a8_jobs72`) |
| Admission rate, the same with 13 REs a job | 3 cycles per RE | 3.000 | `make test` (`top_a8_jobs13`) |
| Admission rate, three prior beats per RE from a source that presents a beat every cycle, rank 4 with 1024-QAM | 3 cycles per RE | 3.000 | `make test` (`top_apr_rate`) |
| Admission rate, jobs with and without priors back to back, every mode | 3 cycles per RE | 3.000 | `make test` (`top_apr_jobs`) |
| Admission rate, jobs of eight, four and two antennas in turn, and 1024-QAM jobs of every antenna count | 3 cycles per RE | 3.000 and 3.000 | `make test` (`top_a8_changes`, `top_a8_q1024`) |
| Admission rate, a job in groups of one RE whose records are all in the store | 3 cycles per RE while the QR unit writes no record (`doc/interface.rst`, Admission and latency) | 3.000 | `make test` (`top_groups_one`) |
| Latency, handshake to last LLR beat, every RE and mode, at every antenna count, with and without priors | identical, at most 160 | 137 in all 208 runs that measure it | `make test` |
| REs admitted and slots lost per refused LLR beat, one, two and three beats per RE, one refusal pattern | no slot lost beyond the output bandwidth, at most one per refused beat at three beats | 54.5, 30.0 and 23.1 REs, 0, 0 and 0.5 slots, and every RE admitted 3 cycles after the last refusal left at 137 | `make test` (`top_lag_b1`, `top_lag_b2`, `top_lag_b3`) |
| Output credits when refused beats keep pace with the free beat cycles (TREADY high one cycle in three) | every beat bit-exact with its tags | pass, all 64 credits taken | `make test` (`top_lag_fill`) |
| Channel-group latency at the ports | at most 200 | 110 at two and four antennas, 112 at eight | `make test` (`top_rate`, `top_a8_rate`, `top_qr_x2`) |
| QR unit latency, group to record written | at most 200 | 106 at every antenna count | `make test` (`qr`) |
| QR rate | one group per 18 cycles | 18.0 at every antenna count, in the unit and at the block's ports | `make test` (`qr`, `top_qr_x2`, `top_qr_x4`, `top_qr_x8`) |
| QR reconstruction, largest part of A - QR in units of A | at most 2.5 (`doc/detection.rst`) | 1.75 over 1,106 records of two, four and eight antennas | `make test` (`qr`) |
| BER gap to exact max-log ML at 1e-2, 4x4 16-QAM | 1.0 dB | 0.38 dB | `make ber` |
| BER gap to exact max-log ML at 1e-2, 2x2 256-QAM | 1.0 dB | 0.09 dB | `make ber` |
| BER gap to exact max-log ML at 1e-2, 2x2 1024-QAM | 1.0 dB | 0.01 dB | `make ber` |
| BER gap to exact max-log ML at 1e-2, 8x4 16-QAM | 1.0 dB | 0.06 dB | `make ber` |
| A posteriori BER gap to exact max-log MAP with the same priors at 1e-2, consistent Gaussian priors at a mutual information of 0.5, 4x4 16-QAM | 1.0 dB | 1.13 dB, missed (known issues) | `make ber` |
| The same, 2x2 256-QAM | 1.0 dB | 0.62 dB | `make ber` |
| The same at a mutual information of 0.25 and 0.75, 4x4 16-QAM and 2x2 256-QAM | reported | 0.57 and 2.51 dB, 0.25 and 2.34 dB | `make ber` |
| Mean absolute LLR error against float, every mix without priors (the 1.0, 1.1 and 1.2 mixes) | 2% of clip | 0.04% to 0.46% on every mix apart from the two below | `make accuracy` |
| Mean absolute LLR error against float, multi-user 4x4 with a 1024-QAM wanted layer 6 and 12 dB below three QPSK interferers (design review A1) | 2% of clip | 0.83% and 1.26%, 2 of 2 mixes | `make accuracy` |
| Mean absolute extrinsic error against float, prior mixes of every mode (single-user, multi-user with the wanted layer at each position, rank 1, SFBC, 2x2, eight antennas, 1024-QAM, saturated samples) at a mutual information of 0.5 | 2% of clip | 0.09% to 0.45% on every prior mix, and 1.16% on the 12 dB mix of A1 | `make accuracy` |
| Top-level and unit tests | all pass | 713 of 713 runs pass, no known failures | `make test` |
| Constrained-random REs per `make test`, ten seeds, eight antennas on a third of the jobs and priors on about 40% | 20,000 | 24,615 REs and 13,637 prior beats, bit-exact | `make test` (`top_random_*`) |
| Constrained-random regression outside CI, seeds 1001 to 1064 and 2001 to 2064 | all pass | 64 of 64 and 64 of 64, bit-exact | `make regress` |
| Flush at each of the 18 cycles of the channel-group period, the QR unit's take included, at two and at eight antennas | every beat before the flush bit-exact, no hang, and the rate back after it | pass, 20 offsets each, 18.000 cycles per group after every flush | `make test` (`top_flush_at_x2`, `top_flush_at_x8`) |
| Clock-gate open cycles, every gate and RE or channel group, against the gating rule, prior gates included | exact | exact in every top-level test | `make test` |
| Test enable high: every gate open in every cycle, outputs as with it low | bit-exact | pass, eight antennas and changes of antenna count included | `make test` (`top_test_en_*`) |
| Line and branch coverage of the RTL | 90% | 98.5% and 98.2%, 364 of 364 cover points | `make coverage` |
| Controller ordering, output schedule, lag count and context allocation proof at small sizes, three contexts | proved | unbounded proof passes | `make formal` |
| Packer order, framing, hold, schedule and credit proof at small sizes, twelve contexts | proved | passes, bounded at 24 cycles (18 with TDATA) | `make formal` |
| Aligner framing, pairing, half-flag and prior-group proof at small sizes (one prior group for every admitted RE of a prior job, in order, none lost or duplicated, and progress), with a model of each input's runs, tag marks, late starts and silent drops (groups and fills only for jobs an input started, skipped or ended by a run, replaced groups zero, no error bit beyond the rules, and a run-ended job's fill or zero group within two slots), one- and two-beat REs, twelve contexts, four tags | proved | passes, bounded at 18 cycles (`prove`, 951 s), 16 (`prove_frame`, 557 s) and 15 (`prove_errors`, 666 s) in `.ci/run`, with every task at once, against the 1,200 s limit a task of that run, now 1,800 s | `make formal` |
| Mutants (76 one-line faults: 69 drawn, six of them over lines of release 1.3, six over the lines of the first framing change after it and six over the lines of the passed-job marks and prior queue change, and m54 to m60, which bring back the faults of the seven rows that had left) | killed, proved equivalent, or at most two waived | 68 killed, 7 proved equivalent (m04, m05, m21, m43 and m80 by miters of their own, m19 and m25 by the equivalence checker), none waived, m50 open (known issues). m06 lost its line to the runs and follows its fault to the RX receiver's run flag, where `top_r1_qpsk` kills it, and m68 follows the prior queue's tag match to its new AND of queued entries and tag compares | `make mutants` |
| Outputs between units straight from a register | every unit | 6 of 12 jobs: the prior sideband outputs (`o_apr`) of `lcw_rot`, `lcw_top`, the three `lcw_lower` jobs and `lcw_chyp` leave through a NOR2 after the register (known issues) | `make boundary` |
| Synthesized netlist, back-to-back eight-antenna jobs at 70% valid and ready | bit-exact | bit-exact | `make netlist-test` |
| Synthesized netlist from unknown registers, control outputs after reset | known on every cycle | all known | `make netlist-reset` |
| Whole block at 2500 ps, slow corner, layout estimate | no negative slack | +26.0 ps (1,808,773 cells, 265,598 um2) | `make synth` |
| Whole block at 2500 ps, slow corner, the netlist's own timing | no negative slack | -311.8 ps, inside units (below) | `make synth` |
| Every unit laid out whole: routed, no DRC, wiring fault or overlap, setup and hold at WC and BC, equivalent | every job | 12 of 12 jobs pass, with at least 28.8 ps of setup slack at WC (`lcw_pack`, table below) | `make pnr` |
| Whole block laid out | routed and equivalent | not run (known issues) | `make pnr-block` |

The BER and accuracy figures come from the bit-exact model, which the RTL
matches on every top-level case. The channel-group figure at the ports
includes the aligner and the record load, and exceeds the plan's internal
budget of 110 cycles at eight antennas by the two extra channel beats.

The netlist's own timing has ideal clocks and no buffers on its high-fanout
nets. Every negative path in it lies inside one unit, or runs from a block
input into the aligner: the counter-hypothesis unit's redetection lanes
(-311.8 and -276.2 ps in the netlist, +163.4 in the `lcw_chyp` layout), a
lower stage's lane pipeline (-292.7, +267.9 in `lcw_lower:STAGE=2`), the LLR
unit's combining path and its scaler (-260.9 and -203.3, +129.4 in
`lcw_llr`), the aligner's RX and prior receivers from the stream inputs
(-218.7 and -129.8, +100.1 in `lcw_align`), the QR unit's pivot and
projection rows (-212.6 and -203.7, +167.6 in `lcw_qr`), the top stage
(-115.4, +234.4 in `lcw_top`) and the rotation unit's banks (-75.2, +265.5 in
`lcw_rot`). No path crosses from one unit into another. The figures come from
`make synth` on commit 7b82eb5. Paths of units whose RTL did not change have
moved by up to 90 ps between syntheses before, and the aligner's RX path by
220 ps between two runs on nearly the same RTL, so one run's netlist figures
are only a guide.

### Area per unit

Each unit as synthesized by the first step of its `make pnr` job on commit
7b82eb5, at the slow corner, against the synthesis of release 1.2 by `make
boundary` (the RTL of bdfd3f3 for the eight units of the accuracy change,
9f42a93 for the register unit, the controller and the aligner, 1.1 for the
packer).

| Unit | Cells | 1.2 cells | Area (um2) | 1.2 area (um2) | Change of area |
| --- | ---: | ---: | ---: | ---: | ---: |
| `lcw_chyp` | 604,246 | 451,531 | 87,350 | 65,220 | +33.9% |
| `lcw_qr` | 256,935 | 252,201 | 38,553 | 37,929 | +1.6% |
| `lcw_llr` | 379,230 | 256,814 | 50,697 | 35,261 | +43.8% |
| `lcw_lower:STAGE=1` | 121,556 | 92,273 | 17,527 | 13,259 | +32.2% |
| `lcw_lower:STAGE=2` | 121,574 | 92,275 | 17,532 | 13,258 | +32.2% |
| `lcw_lower:STAGE=3` | 121,558 | 92,398 | 17,531 | 13,268 | +32.1% |
| `lcw_top` | 89,114 | 60,453 | 12,988 | 8,921 | +45.6% |
| `lcw_rot` | 94,712 | 77,840 | 13,963 | 11,625 | +20.1% |
| `lcw_align` | 27,981 | 12,585 | 4,072 | 1,858 | +119.2% |
| `lcw_pack` | 14,115 | 14,050 | 3,216 | 3,207 | +0.3% |
| `lcw_ctrl:TAP_LLR=116` | 19,748 | 14,797 | 2,942 | 2,202 | +33.6% |
| `lcw_regs` | 3,691 | 3,664 | 503 | 498 | +1.0% |
| Sum of the units | | | 266,875 | 206,506 | +29.2% |

The lower stages and the counter-hypothesis unit grew by a third. Each lane
now carries the penalty of its sliced values, and each flip lane scores a
second value with its own distance, square and penalty (20 more squarers), and
the prior sideband of 640 bits moves with every RE through each stage on gated
registers. The top stage grew by 46% for its prior entries, lane penalties and
sideband, and the rotation unit by 20% for the conversion multipliers. The
aligner grew by 68% in 1.3 for its nine-beat prior buffer, and by 15% more
(3,128 to 3,600 um2, `make pnr JOB=lcw_align` on the first framing change) for
the run counts, the passed tags and the prior queue's copies of each job's
framing, and by 13% more (4,072 um2) for the marks of every tag on each input
(256 on the RX and channel inputs, 512 on the prior input) and the prior
queue's ended bits and LLR counts. The LLR unit grew by 44% for
the extrinsic stage of its search path, the penalty tables of its combining
path and the wider scaler. The controller's growth comes
from the twelve contexts, which release 1.2 did not have.

### Clock gating

The share of lane-cycles that the gates hold closed, out of the 2,160
lane-cycles of the search path's lane gates per RE, with 64-QAM or 1024-QAM on
top (`make gate-share`, test `top_gate_share`, 12 REs a class, on the 1.3
RTL). Rank-1 and SFBC REs open no lane gate, a share of 1.000. A rank-4 RE
with 1024-QAM on top and an L total of 24 opens every lane gate. The flip lanes
grew by a stage in 1.3, which adds 40 lane-cycles and moves the shares by up to
0.005 against 1.2. The antenna rows are gated per channel group in the QR unit
(154 gate cycles for an eight-antenna group, 73 for four antennas, none for
two) and per RE in the rotation unit (14, 7 and none). The prior gates (318 of
the block's 1,153) open only for REs of jobs with priors, so a job without
priors keeps every one of them closed (`doc/design.rst`, Clock gating).

| Mode | L total 8 (64 / 1024) | L total 20 (64 / 1024) | L total 24 (64 / 1024) |
| --- | --- | --- | --- |
| Single-user rank 2 | 0.781 / 0.744 | 0.537 / 0.500 | 0.456 / 0.419 |
| Single-user rank 3 | 0.691 / 0.613 | 0.402 / 0.324 | 0.306 / 0.228 |
| Single-user rank 4 | 0.578 / 0.444 | 0.244 / 0.111 | 0.133 / 0.000 |
| Multi-user rank 4 | 0.694 / 0.639 | 0.361 / 0.306 | 0.250 / 0.194 |
| 2x2 single-user | 0.781 / 0.744 | 0.537 / 0.500 | 0.456 / 0.419 |
| 2x2 multi-user | 0.798 / 0.772 | 0.554 / 0.528 | 0.472 / 0.446 |

### Layout

`make pnr` runs the plan of `syn/syn.mk` from one configuration
(`syn/config.mk`) and one set of constraints (`syn/lcw_top_mimo.sdc`), and
`syn/pnr_report.py` prints the table. Each unit of `lcw_top_mimo` is one job,
laid out whole with the parameters of its instance, and the three lower stages
are one job each (`lcw_lower:STAGE=1` to `3`), because their netlists differ.
Settings that only a large unit needs, such as its time-outs, are keyed on the
unit in `syn/config.mk`. The report fails on any module of the design that no
job covers. The top itself holds only the wiring between the units, which only
`make pnr-block` lays out, and the report says so until that run has passed on
the current RTL. Slacks are in ps at 2,500 ps, at the slow (WC) and fast (BC)
corners. Time is the wall time of the whole job (synthesis, layout, checks and
equivalence), and memory is the peak of its largest process.

A job passes when every net is routed without an open and no cell overlaps
another or leaves its row, neither the router's report nor a DRC run on the
final layout finds a violation, and the equivalence check proves the routed
netlist. Its timing must use the one clock `i_clk` at 2,500 ps on every clock
port and an input or output delay on every other port, with no untimed
endpoint, unclocked register or loop, and it must show a timed path with no
negative slack for setup and hold at both corners.

Every job below comes from one `make pnr` run, one job at a time on eight
cores, in a fresh clone of 7b82eb5 with an empty HOME, after `make synth` in
the same folder. It took 86 minutes and left 52 GB in `build/syn/pnr`. The
1.2 columns give each job's cells and setup slack at WC in the release 1.2
sign-off runs.

| Job | Cells | 1.2 cells | Setup WC | Hold WC | Setup BC | Hold BC | DRC | Equivalence | Time (s) | Peak memory (MB) | 1.2 setup WC |
| --- | ---: | ---: | ---: | ---: | ---: | ---: | ---: | --- | ---: | ---: | ---: |
| `lcw_chyp` | 604,246 | 451,531 | 163.4 | 27.2 | 911.1 | 14.2 | 0 | pass | 1,240 | 12,874 | 215.2 |
| `lcw_qr` | 256,935 | 252,201 | 167.6 | 59.2 | 886.3 | 20.4 | 0 | pass | 542 | 8,799 | 106.5 |
| `lcw_llr` | 379,230 | 256,814 | 129.4 | 32.5 | 883.4 | 14.4 | 0 | pass | 1,732 | 12,721 | 196.7 |
| `lcw_lower:STAGE=1` | 121,556 | 92,273 | 297.5 | 27.1 | 961.6 | 8.9 | 0 | pass | 433 | 4,970 | 518.2 |
| `lcw_lower:STAGE=2` | 121,574 | 92,275 | 267.9 | 31.9 | 938.1 | 10.8 | 0 | pass | 290 | 5,032 | 252.1 |
| `lcw_lower:STAGE=3` | 121,558 | 92,398 | 239.0 | 30.2 | 927.7 | 11.5 | 0 | pass | 292 | 5,013 | 485.3 |
| `lcw_top` | 89,114 | 60,453 | 234.4 | 36.8 | 911.3 | 14.1 | 0 | pass | 207 | 3,900 | 251.2 |
| `lcw_rot` | 94,712 | 77,840 | 265.5 | 48.0 | 924.9 | 24.3 | 0 | pass | 183 | 3,581 | 264.6 |
| `lcw_align` | 27,981 | 12,585 | 100.1 | 45.7 | 319.4 | 16.3 | 0 | pass | 85 | 1,368 | 174.8 |
| `lcw_pack` | 14,115 | 14,050 | 28.8 | 56.6 | 149.2 | 23.8 | 0 | pass | 68 | 832 | 104.7 |
| `lcw_ctrl:TAP_LLR=116` | 19,748 | 14,797 | 483.3 | 61.0 | 819.5 | 25.4 | 0 | pass | 61 | 600 | 463.1 |
| `lcw_regs` | 3,691 | 3,664 | 397.7 | 46.1 | 451.1 | 19.2 | 0 | pass | 43 | 398 | 285.6 |

Every job routes every net with no DRC violation, no wiring fault and no
overlap, meets setup and hold at both corners and is equivalent to its RTL.
The 1.3 layouts had missed setup at WC in two units. The counter-hypothesis
unit missed by 80.2 ps from its tap input through the context's prior bit to
the 640 load enables of its prior line, which now loads on the line's valid
alone. The QR unit missed by 10.2 ps from the flush input to the group ready
through a chain of hold buffers. Its ready now reads the admission and the
count before it, so the stream inputs no longer reach the count's adder. The
top's own wiring between the units is laid out only by `make pnr-block` (see
the known issues).

## Known issues

- The bound on the rotated vector acts in normal operation too, not only on
  saturated samples. The model cuts 5.45% of the rotated parts of QPSK 4x4 at
  4 dB, 2.86% of 16-QAM 4x4 at 11 dB and 0.14% of 1024-QAM 2x2 at 33 dB, nearly
  all at the top position. The floating-point run of `make accuracy` shares the
  bound, so the accuracy figures cannot show what it costs. The BER figures
  against exact max-log ML include it.
- The a posteriori BER of 4x4 16-QAM with consistent priors at a mutual
  information of 0.5 is 1.13 dB from exact max-log MAP at 1e-2 (1.08 dB with
  another seed), against the target of 1.0 dB (`make ber`, which exits
  non-zero for it). 2x2 256-QAM meets at 0.62 dB. The figures at 0.75 are 2.51
  and 2.34 dB. The lower stages and the redetection lanes slice by distance
  alone, so once the priors outweigh the distances the list and the flip paths
  below the top hold values that the priors rule out (design review P6). For
  the same reason a search job with priors on an all-zero channel, or with a
  tiny noise weight, does not send the extrinsic 0 that exact max-log MAP
  sends: 11 of 22 single-user and multi-user cases of the model's check differ
  (`dv/model/check_model.py`, two checks listed there as known failures). Rank
  1, SFBC and the case of design review P2 are exact. A second value per
  dimension in the lanes is the identified fix, and it does not fit the lane
  pipeline's eight stages as they stand. This is the first attempt at the
  target.
- Mutant m50 (the negative branch of the symmetric distance saturation, now
  the package function `lcw_pkg::dist_sat`) is believed equivalent, as it was
  in 1.2, but its proof has not been redone. The 1.2 miter covered the one copy
  in the top stage's ranking, and the function now serves the top stage, the
  lanes, the flip paths and the combining path. The equivalence checker on
  `lcw_lane_pos` ended without a verdict. The row is marked open in the table.
- The unbounded proof of mutant m21 on the LLR unit now takes about 30
  minutes, against a few minutes in 1.2, because the unit's search path gained
  the extrinsic stage. `make mutants` allows a proof task 45 minutes, and the
  CI run takes well over the half hour that it aims at.
- `make boundary` fails 6 of its 12 jobs. In `lcw_rot`, `lcw_top`, the three
  `lcw_lower` jobs and `lcw_chyp`, the 640 bits of the prior sideband output
  (`o_apr`) leave through a NOR2 after the register, which forces the prior
  penalties of a job without priors to zero. Release 1.3 added that logic and
  `make boundary` was not run on it before. The units' layouts time those
  paths inside each unit, and the paths between units are not laid out
  (`make pnr-block`). Not mended, because those units are outside the framing
  change.
- The prior stream has no mark between groups. A beat lost inside a job that
  keeps its TLAST shifts every later group of the job by one beat, and those
  REs are detected with the wrong priors and no error flag, until TLAST comes
  one beat early and raises APR_SHORT (design review P7).
- The full-rate test of three prior beats per RE (`top_apr_rate`) also passes
  with a buffer of two groups, because its source runs ahead of the RX stream,
  so it does not show the need for the third group that design review P3
  states.
- A job with priors whose prior beats never come, and which no later start
  skips, waits for them, as a job waits for any missing input.
- The channel input matches a start against a context's current tag. A
  context reused by a later job while the channel stream still owes beats of
  an ended job could make that input wait on the wrong job. The prior input
  keeps each job's tag from its commit and is not affected. No test shows the
  case, and it was found by reading.
- For the odd RE of an SFBC pair the LLR unit takes the factor and shift of
  x2's LLRs from the odd RE's own sideband, and the model from the even RE's.
  They are equal because a pair never spans two groups, and a fill RE at an
  odd position takes the fill rules of `doc/detection.rst`. Every SFBC test
  is bit-exact, but no test was written for the difference.
- The aligner takes the first beat of an eight-antenna RE into its hold
  register before it sees it, so that a pair can be judged in one slot. A
  start beat can therefore land in the register when a start cuts or skips an
  eight-antenna job. If that start opens a two- or four-antenna job, the job's
  RE 0 is admitted from the register and has no handshake of its own, so its
  latency counts from its slot, and `doc/interface.rst` lists it as the second
  exception to LAT. Jobs without input errors are not affected.
- An eight-antenna job whose last RE lost its second half, with no TLAST and
  no job behind it, waits for that half, as any job waits for a missing last
  RE.
- A driver that wrote 1 to the unused bit 5 of DESC_CFG, which 1.1 ignored,
  now selects eight antennas. The specification reserved the bit.
- The rotation unit's antenna gates of a fill RE follow the record that its
  slot points at, and the model takes the job's antenna count. They agree in
  every test, but a fill RE has no group of its own, so the specification
  does not fix which record that is. The outputs do not depend on it.
- The QR unit's four-term sums (one stage each, by a carry-save tree and one
  add) and the rotation unit's adds of 33 to 36 bits exceed the design's stage
  rules (`doc/design.rst`, Stage timing). Synthesis merges the QR unit's
  per-row copies of its operand selects back into one, so the netlist's own
  timing misses by 203.7 ps there. The `lcw_qr` layout meets setup by 167.6 ps.
- The whole-block synthesis's own timing (`make synth`) has paths from the
  RX and prior stream inputs into the aligner at -218.7 and -129.8 ps, where
  the decisions now read the tag marks. The aligner's layout meets setup by
  100.1 ps.
- `make pnr-block` was not run for 1.1, 1.2, the twelve contexts or 1.3. Its one try on release 1.0
  (942,612 cells) finished synthesis, floorplan and placement, then the kernel
  killed the layout in clock tree synthesis for lack of memory at 9,360 MB,
  5,614 s into the job, with -597 ps of hold left on the aligner's input
  registers. The twelve-context block is 1,392,418 cells. So the wiring between the units
  is not laid out, and no whole-block layout figure exists. The unit layouts
  and the registered unit boundaries stand in for it. `make pnr` passes with
  its line "NOT LAID OUT lcw_top_mimo", which says so.
- The layout's port check asks for an input or an output delay on every port,
  not for both a min and a max. The constraints set both on every data port
  (`syn/lcw_top_mimo.sdc`), but a constraint file that dropped one side would
  still pass.
- A full `make pnr` leaves about 52 GB in `build/syn/pnr`, and a job that runs
  out of disk fails, so the run needs that much free space. Earlier layouts
  of 1.3 stopped that way when other runs shared the disk.
- The QR reconstruction bound of `doc/detection.rst` is 2.5 units of the scaled
  channel, where 1.0 stated 2, because the scaled channel has four times the
  range against the same Q1.15 columns. The model's self-check
  (`dv/model/check_model.py`) finds at most 1.75 over 12,000 random groups,
  and the QR unit's testbench 1.75 over the 1,106 records of its cases
  (`make test`, test `qr`). Eight-antenna groups whose parts are all close to 2^13 reached 2.42 in
  a run of 3,024 such groups outside the suite, because R saturates there.
- The LLR unit's x2 decision compares two sums of two PEDs and ORs in a
  saturation flag in one stage, against the design's timing rules
  (`doc/design.rst`, stage timing). The `lcw_llr` layout meets setup by
  129.4 ps.
- Release 1.3 adds stages that break the design's timing rules
  (`doc/design.rst`, Stage timing): the lane's last stage adds both shifted
  PEDs and the penalty, the top stage's metric adds both shifted PEDs and both
  penalties, and the LLR unit's PED stages square, shift and saturate in one
  stage. The lane, top stage and LLR unit layouts meet setup by 129.4 ps or
  more.
- The lane pipeline (`rtl/lcw_lane_pos.sv`) keeps a three-input add in each of
  its second and third stages, against the design's timing rules
  (`doc/design.rst`, stage timing). A ninth stage would split them, but the
  redetection banks need the pipeline's latency to be 2 modulo 3, and 11
  stages do not fit in the counter-hypothesis unit's 54 cycles. The layouts
  that hold it meet setup (`lcw_lower`, `lcw_chyp`).
- The packer's credit return is the one output between units with logic in
  front of it, because it follows `i_llr_tready` in the same cycle. The SDC
  splits its cycle and leaves 150 ps for the wire between the two units. Both
  unit layouts meet their share, but only a layout of the whole block would
  time the wire itself.
- Clock gating costs area. Gating each lane keeps synthesis from sharing the
  slot values across the eight lanes, and the ungated lane output registers of
  the top and lower stages add about 536 registers per unit. An idle lower
  stage (2x2, rank 2 or 3) still clocks each candidate through its input and
  wait registers to keep the latency. The sideband stores, the top stage's
  slot-value store, and the counter-hypothesis unit's list minimum, delay
  lines, group reductions, decision and shared level products are not gated.
  The QR row gates open for a fixed schedule per group, whatever its rank.
- A run of groups of one RE loses a slot for each record that the QR unit
  writes during it, and no two groups of one RE may follow each other for full
  rate (`doc/interface.rst`).
- The specification does not say which layer order a fill RE takes, because it
  has no channel group. The gating monitor accepts any order of the job's
  modulations that explains every gate of such an RE.
- When both input streams start together, the first job loses one slot because
  no record is loaded ahead yet. The rate is 3.000 from then on.
- A job whose start is lost and whose end mark is also wrong (a TLAST or end
  flag missing or early) frames no run exactly, so it waits for a later job's
  start, which skips it, or for a flush. So does the last job when its start
  is lost behind a job that ended with RX_LONG, APR_LONG or CH_END_MISSING and
  whose extra beats never reach an end mark, because the silent drop takes its
  beats (design review L5). Both take two faults on one input.
- Leftover beats that frame exactly as the oldest queued job, such as the rest
  of a job behind a spurious TLAST whose length matches the next job's, end
  that job with the start error, and its own start is then a late start. After
  a reset in mid-traffic, leftover beats that meet an already committed job
  raise the start error even when they end no job, because a reset starts no
  silent drop.
- When a channel packet loses its TLAST, the channel input drops the next
  packet as its extra beats, end flag included. If that packet was the job's
  last and no later job's start follows, the job waits for a group that never
  comes (design review L6). The rule is older than the runs, no test covers
  it, and it is not mended.
- The start checks tell jobs apart only by their tags. With repeated tags a lost
  or damaged start can give one job the beats of another (design review L7),
  and so can a prior stream that lags the RX stream while a later job with
  priors reuses the tag of an earlier one whose prior beats are still to come
  (L11).
- A damaged start tag that lands on a marked tag is taken as a late start, so
  its job waits for a later job's start or a flush. Since a start in order
  clears the marks, this takes two faults on one input on neighbouring jobs,
  such as a lost start whose run ended the job before (design review L10). No
  test.
- A job sent twice begins a run with its second start, which ends the next job
  when the lengths match, and that job's own start is then late (design review
  L12). The last-twelve-tags rule dropped such a start, but it cannot be told
  apart from a damaged tag that names an earlier job, which must begin a run.
- A flush empties the inputs' queues, and the interface asks every source to
  drop the beats of the jobs committed before it. A prior source that keeps
  sending its backlog after a flush ends the new jobs of the same length with
  zero priors (design review L13). No test.
- The prior receiver judges a start that waited in its hold register behind
  zero groups against the queue as it is when the start is judged, so an
  eviction in between makes it a quiet start. The interface states the order
  only for a start taken in the eviction's own cycle. No test.
- Seven mutant rows had left the table in earlier releases because their
  lines were gone (m14 in 1.0, m02, m22, m26 and m30 in 1.1, m38 and m28 in
  1.2). Their faults are back as rows m54 to m60, on the lines that now do the
  same jobs, and every one is killed by the test of the row it brings back.
  Rows now follow their faults to new lines instead of leaving
  (`doc/test_plan.rst`, Mutants). m56 has the same line and fault as m40,
  because the odd RE's imaginary x2 distance that m22 changed is now that
  line, so the table holds 52 distinct faults. m58 and m60 are hand-written
  faults (the saturating sum replaced by a plain difference, and a negated
  lag compare) under the operator names of the rows they bring back. The
  draw over the lines of the accuracy change found no changed line of a
  control unit, so its six rows are all datapath rows.
- The mutant proofs by miter assume what the block's other units guarantee at
  the miter's inputs, each checked by an assertion in simulation and named in
  the row's text: admissions only in phase 1 of the slot grid (m05), taps at
  least three cycles apart and a non-negative R diagonal (m50). The proofs of
  m43 and m50 take the clock gates as clock enables, and the m21 and m50
  proofs replace wide products or squares by values whose relation
  another task or a stated argument supplies (`doc/test_plan.rst`, Formal
  proofs). The proof of m50 takes 9 to 10 minutes with two tasks at a time,
  above the 5 minutes aimed at for one row, because each of its eleven tasks
  elaborates both copies of `lcw_top` again.
- Some edges of the accuracy change are reached by no test. A distance of
  exactly 2^19 saturates to 2^19 - 1, and the 256 units that this takes off
  its PED cannot show in an LLR. Ties of the common-scale norms are directed
  only at the first QR step. Between a T of about 42 and the top of its range
  every magnitude is 1, so the shift is seen there only through the clip.
- The formal proof of the controller runs at reduced tap offsets, credits and
  flush length, and at three contexts through the controller's `CONTEXTS`
  parameter. Its simulation harness runs the twelve. The proof assumes
  modulation codes of 0 to 4, which only the register unit's commit check
  guarantees.
- The packer and aligner proofs are bounded (24 and 18 cycles from reset),
  because PDR did not close on them within a CI run. They reach a few groups
  and one flush in the packer and the first REs in the aligner, now with
  two-beat REs. Longer runs and context reuse are checked only by the same
  properties in simulation (`doc/test_plan.rst`, Formal proofs). The bounded
  proofs run on Bitwuzla, and the packer's assertions are split into three
  tasks, so the packer's longest proof task (`prove_packet`) takes about
  two minutes against the 30-minute limit of `make formal`, where the
  packer's single ABC bmc3 task took about ten beside it (`doc/test_plan.rst`,
  Formal proofs). The aligner
  proof proves that no malformed pair is admitted and that RX_HALF comes only
  with the fill that ends a job, and simulation alone checks that a malformed
  RE always ends its job.
- The aligner proof checks the framing rules of runs, late starts and silent
  drops only at its bounded depths (15 to 18 cycles from reset), which reach a
  run that ends a job and a late start, and its model keeps a set of six
  marked tags per input in place of a mark for each of the 256 tags (no input
  marks more within the depth). The proof's sources send only four tags, so the
  marks of the other tags are proved only at reset. The proof never checks the
  tag that a start error reports (ERR_JOB), so a late start and a run that ends
  no job look alike to it, and it still passed on a channel receiver that never
  clears its marks. The prior queue's bound of sixteen jobs, its evictions and
  quiet marks are outside the proof and its simulation harness, whose contexts
  retire only after every input has passed their jobs, and only the top-level
  tests check them. The simulation harness on seed 8, which `make formal` does
  not run, ends with too little prior traffic (660 groups against its floor of
  1,000). Longer sequences are checked by the same properties in the
  simulation harness and by the top-level tests. Where the rules leave an outcome to the
  receivers' timing (a beat presented in a commit's cycle, a beat behind owed
  zero groups), the harness stops modelling that input until the next flush.
- The aligner proof assumes that a context is not reused while the channel
  receiver still owes groups of the context's old job, because a group names
  its job only by context.
- The synthesized netlist runs one top-level case (`make netlist-test`), not the
  whole suite, with the test enable low and without the clock-gating monitor,
  which binds into `lcw_clock_gate`.
- The top-level testbench keeps a job's antenna count and RE count by its job
  tag. A tag reused with another antenna count while the older job with that
  tag is still queued would be misjudged there, though the rule for a start
  held in the hold register reads each queued job's own count. No case reuses
  a tag that way.
- No test flushes while all twelve contexts hold jobs and a descriptor is
  pending. The interface's flush rules cover it, and the review of the
  twelve-context change worked the case through by reading only.
- When the controller proof's `prove_state` task finds a real fault, the
  proof tool reports the failure and then ends with an error while writing
  the trace, so no trace is left. The target fails as it must.
- The top-level testbench draws its random choices per process, so a new
  process or static initializer in `dv/top/tb_top.sv` changes which cycle
  alignments a seed reaches. The flush-edge tests (`top_flush_edge_*`) pin the
  alignments that the random flush found.
- The elaboration check reports a same-edge warning wherever a signal reaches the
  clock-gate wrapper's enable, because the wrapper is a black box there.
