# Longclaw-MIMO

Longclaw-MIMO is a soft-output 4x4 MIMO detector for a 5G NR and LTE modem. It
takes received vectors and channel estimates on two AXI4-Stream inputs, factors
each channel group with a sorted QR, runs a fixed-complexity tree search with
counter-hypotheses per resource element (RE), and sends 8-bit max-log LLRs on an
AXI4-Stream output, one RE every three cycles at a constant latency. Software
configures jobs through an AXI4-Lite register window. The design is
SystemVerilog on one clock and targets ASAP7 at 400 MHz.

This is release 1.1, which the VERSION register reads as 0x00010100. It adds
1024-QAM on any layer, in every mode, to release 1.0, and software written for
1.0 keeps working unchanged. The results table gives the figures of the
release's sign-off runs, each with the make target that measured it, and the
known issues at the end list what those runs did not show or missed.

```
 s_axis_ch (256b) --> lcw_align --> lcw_qr --(factorization store, 16 records)--+
 s_axis_rx (128b) --> lcw_align -----------------------------------------------+--> lcw_rot
 lcw_rot --> lcw_top --> lcw_lower x3 --> lcw_chyp --> lcw_llr --> lcw_pack --> m_axis_llr (128b)
 s_axil <--> lcw_regs <--> lcw_ctrl (contexts, credits, output schedule, slot line, flush)
```

## Features

- Single-user spatial multiplexing at rank 1 to 4, multi-user detection with the
  wanted layer on top of the tree, LTE SFBC with two transmit ports, and 2x2
  operation, chosen per job.
- QPSK, 16-QAM, 64-QAM, 256-QAM and 1024-QAM, per layer and mixed freely. The
  1024-QAM code sits in a register field that reads 0 for a 1.0 driver
  (`doc/interface.rst`, Registers).
- Sorted QR of the real-valued channel with a per-job ordering rule, an inverse
  square root from a seed table and two Newton steps, and a 16-record
  factorization store.
- Early-pruned fixed-complexity search with a per-parent L vector of up to 24
  candidates (32 entries for 1024-QAM), a flip path for every sent bit (up to
  40 per RE), and max-log LLRs whose sign always matches the decision.
- R(k,k) times every PAM level formed once per tree position and slot, and
  shared by the eight lanes of a lower stage and the ten pipelines of a
  redetection bank (`doc/design.rst`, Shared level products).
- Rank-1 maximal-ratio combining and SFBC combining by squared Euclidean
  distance over all 32 PAM values.
- Up to 40 LLRs per RE in one to three beats, sent back to back. Admission
  waits while the output is behind its schedule, so a refused beat costs at
  most one admission slot, and every RE admitted three or more cycles after
  the last refused beat leaves at LAT again (`doc/interface.rst`, Output
  schedule).
- Eight job contexts, framing by count, and recovery from malformed, short and
  long jobs on both inputs without hanging.
- Software flush, and per-entry tags in the 64-entry output buffer.
- Clock gating of every candidate lane, re-detection lane, flip path, idle
  search stage and the lower stages' shared products, set per RE from its own
  job context and ordering, with no change to the schedule (`doc/design.rst`,
  Clock gating). 786 gates.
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
combining paths (`lcw_llr`) and the output packer (`lcw_pack`).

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

The figures come from the sign-off runs of release 1.1, whose RTL is that of
commit 67c22b5. Later commits change only the mutant table and documentation.
`.ci/run` passed with an empty HOME in a fresh clone of 5f9d087 (lint, test,
elab, coverage, formal and mutants, 26 minutes). An earlier run on 4af93bf had
failed at mutants because m04 survived, which the mutant table now lists as
open (known issues). `make synth`, `make netlist-test` and
`make netlist-reset` ran in another clone of 67c22b5. `make ber` and
`make accuracy` run the model alone. `make gate-share` and `make boundary` ran
on earlier commits whose RTL differs from 67c22b5 only in simulation-only
assertions and in the LLR unit's x2 decision, and the boundary check of
`lcw_llr` ran again on 67c22b5. `make regress` ran in a fresh clone of adf869d.
`make pnr-block` was not run for 1.1. `make pnr` ran job by job (`make pnr JOB=...`, up to five jobs at a time on two to four cores each, beside the other runs) in one clone whose RTL and layout settings equal those of 67c22b5, except that the three lower-stage jobs ran before a simulation-only assertion of `rtl/lcw_lower.sv` changed, which synthesis does not read. The `lcw_llr` job ran on 67c22b5, and its equivalence check ran a second time on the same routed netlist after the kernel had killed the first one for memory while CI ran beside it.

| Figure | Target | Measured | Make target (test) |
| --- | --- | --- | --- |
| Admission rate, rank 4, groups of 6, L total 24 | 3 cycles per RE | 3.000 | `make test` (`top_rate`) |
| Admission rate, rank 4 with 1024-QAM on every layer, groups of 6, L total 24 | 3 cycles per RE | 3.000 | `make test` (`top_q1024_rate`) |
| Admission rate, ten mixed jobs of 12 REs | 3 cycles per RE | 3.000 | `make test` (`top_jobs`) |
| Admission rate, sixteen back-to-back 1024-QAM jobs of 12 REs in every mode | 3 cycles per RE | 3.000 | `make test` (`top_q1024_jobs`) |
| Admission rate, a job in groups of one RE whose records are all in the store | at most 4 cycles per RE (`doc/interface.rst`) | 4.000 | `make test` (`top_groups_one`) |
| Admission rate across a single group of one RE between groups of two, records in the store | 3 cycles per RE (`doc/interface.rst`) | 3.000 | `make test` (`top_groups_split`) |
| Latency, handshake to last LLR beat, every RE and mode, 1.0 modes and 1024-QAM | identical, at most 160 | 137 in all 84 runs that measure it | `make test` |
| Refused LLR beats against lost admission slots, three-beat REs under sparse refusals | at most one slot per refused beat | 12, 8 and 10 slots for 15, 16 and 18 refused beats on three seeds, and the 413, 430 and 401 REs admitted after the output caught up all left at 137 | `make test` (`top_q1024_stall`) |
| Channel-group latency at the ports | at most 200 | 113 to 114 | `make test` (`top_rate` and others) |
| QR unit latency, group to record written | at most 200 | 107 | `make test` (`qr`) |
| QR rate | one group per 18 cycles | 18.0 | `make test` (`qr`) |
| QR reconstruction, largest part of A - QR in units of A | at most 2.5 (`doc/detection.rst`) | 1.40 over 602 records | `make test` (`qr`) |
| BER gap to exact max-log ML at 1e-2, 4x4 16-QAM | 1.0 dB | 0.34 dB | `make ber` |
| BER gap to exact max-log ML at 1e-2, 2x2 256-QAM | 1.0 dB | 0.10 dB | `make ber` |
| BER gap to exact max-log ML at 1e-2, 2x2 1024-QAM | 1.0 dB | 0.02 dB | `make ber` |
| Mean absolute LLR error against float, the 1.0 mixes | 2% of clip | 0.47% at most | `make accuracy` |
| Mean absolute LLR error against float, 1024-QAM mixes | 2% of clip | 0.05% to 1.66% in 9 of 11 mixes, 3.84% for multi-user 4x4 with three QPSK interferers and 64.9% with samples saturated at 8 times full scale (known issues) | `make accuracy` |
| Top-level and unit tests | all pass | 291 runs pass, no known failures | `make test` |
| Constrained-random REs per `make test`, ten seeds, 1024-QAM on about one layer in five | 20,000 | 24,617, bit-exact | `make test` (`top_random_*`) |
| Constrained-random regression, 48 seeds outside `make test` (1101 to 1148) | bit-exact | 48 of 48 pass, 122,896 REs | `make regress` |
| Clock-gate open cycles, every gate and RE, against the gating rule | exact | exact in every top-level test | `make test` |
| Test enable high: every gate open in every cycle, outputs as with it low | bit-exact | pass, 1024-QAM included | `make test` (`top_test_en_*`, `top_q1024_test_en*`) |
| Line and branch coverage of the RTL | 90% | 97.4% and 97.0%, 288 of 288 cover points | `make coverage` |
| Controller ordering and output-schedule proof at small sizes | proved | unbounded proof passes | `make formal` |
| Packer order, framing, hold, schedule and credit proof at small sizes | proved | passes, bounded at 24 cycles (18 with TDATA) | `make formal` |
| Aligner framing and pairing proof at small sizes | proved | passes, bounded at 18 cycles | `make formal` |
| Mutants (36 one-line faults, six of them over 1024-QAM lines) | killed, proved equivalent, or at most two waived | 30 killed, 3 proved equivalent, 2 waived, 1 open (m04, known issues) | `make mutants` |
| Outputs between units straight from a register | every unit | 12 of 12 jobs, one port excepted (`doc/design.rst`) | `make boundary` |
| Synthesized netlist, back-to-back 1024-QAM jobs at 70% valid and ready | bit-exact | bit-exact, 24 s | `make netlist-test` |
| Synthesized netlist from unknown registers, control outputs after reset | known on every cycle | all known, 8 s | `make netlist-reset` |
| Whole block at 2500 ps, slow corner, layout estimate | no negative slack | +12 ps, 1,205,719 cells, 180,336 um2, 786 clock gates | `make synth` |
| Whole block at 2500 ps, slow corner, the netlist's own timing | no negative slack | -164.0 ps, every negative path inside one unit | `make synth` |
| Every unit laid out whole: routed, no DRC, setup and hold at WC and BC, equivalent | every job | 12 of 12 jobs pass (table below) | `make pnr` |
| Whole block laid out | routed and equivalent | not run for 1.1 (known issues) | `make pnr-block` |

The BER and accuracy figures come from the bit-exact model, which the RTL
matches on every top-level case. The channel-group figure at the ports includes
the aligner and the record load, and exceeds the plan's internal budget of 110
cycles, not the limit.

The netlist's own timing has ideal clocks and no buffers on its high-fanout
nets. Every negative path in it lies inside one unit, and that unit's layout
meets setup there: the LLR unit's x2 decision, minimum trees and scalers
(-164.0 ps in the netlist, +170.6 ps in the `lcw_llr` layout), the QR pivot,
projection and scaling steps (-135.9, +123.9 in `lcw_qr`), the rotation unit
(-36.2, +322.0 in `lcw_rot`) and the counter-hypothesis unit's redetection
bank B (-13.7, +240.6 in `lcw_chyp`). No path crosses from one unit into
another.

### Clock gating

The share of lane-cycles that the gates hold closed, out of the 2,120
lane-cycles of the search path's lane gates per RE, with 64-QAM or 1024-QAM on
top (`make gate-share`, test `top_gate_share`, 12 REs a class). Rank-1 and SFBC
REs open no lane gate, a share of 1.000. A rank-4 RE with 1024-QAM on top and
an L total of 24 opens every lane gate.

| Mode | L total 8 (64 / 1024) | L total 20 (64 / 1024) | L total 24 (64 / 1024) |
| --- | --- | --- | --- |
| Single-user rank 2 | 0.783 / 0.749 | 0.534 / 0.500 | 0.451 / 0.417 |
| Single-user rank 3 | 0.693 / 0.620 | 0.399 / 0.325 | 0.301 / 0.227 |
| Single-user rank 4 | 0.581 / 0.453 | 0.242 / 0.113 | 0.128 / 0.000 |
| Multi-user rank 4 | 0.692 / 0.637 | 0.352 / 0.297 | 0.239 / 0.184 |
| 2x2 single-user | 0.783 / 0.749 | 0.534 / 0.500 | 0.451 / 0.417 |
| 2x2 multi-user | 0.797 / 0.773 | 0.548 / 0.524 | 0.465 / 0.441 |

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
equivalence), and memory is the peak of its largest process. The 1.0 column
gives each job's cell count in release 1.0.

| Job | Cells | 1.0 cells | Setup WC | Hold WC | Setup BC | Hold BC | DRC | Equivalence | Time (s) | Peak memory (MB) |
| --- | ---: | ---: | ---: | ---: | ---: | ---: | ---: | --- | ---: | ---: |
| `lcw_chyp` | 445,496 | 366,169 | 240.6 | 28.5 | 950.5 | 11.8 | 0 | pass | 3,177 | 9,854 |
| `lcw_qr` | 134,366 | 135,251 | 123.9 | 57.9 | 872.8 | 18.1 | 0 | pass | 1,740 | 4,696 |
| `lcw_llr` | 233,758 | 139,320 | 170.6 | 35.9 | 894.0 | 14.8 | 0 | pass | 1,974 | 11,381 |
| `lcw_lower:STAGE=1` | 90,430 | 72,525 | 378.2 | 30.3 | 993.6 | 11.0 | 0 | pass | 1,169 | 3,424 |
| `lcw_lower:STAGE=2` | 90,523 | 72,527 | 304.9 | 24.5 | 967.3 | 9.2 | 0 | pass | 449 | 3,596 |
| `lcw_lower:STAGE=3` | 90,693 | 72,525 | 245.8 | 30.3 | 939.7 | 11.1 | 0 | pass | 1,047 | 3,479 |
| `lcw_top` | 58,282 | 42,345 | 387.2 | 35.2 | 988.1 | 14.6 | 0 | pass | 426 | 2,089 |
| `lcw_rot` | 40,174 | 40,086 | 322.0 | 69.2 | 963.8 | 31.8 | 0 | pass | 471 | 1,467 |
| `lcw_align` | 7,791 | 7,761 | 100.6 | 55.9 | 302.4 | 20.0 | 0 | pass | 163 | 836 |
| `lcw_pack` | 14,027 | 13,284 | 104.7 | 55.6 | 190.2 | 24.8 | 0 | pass | 143 | 683 |
| `lcw_ctrl:TAP_LLR=116` | 14,616 | 10,670 | 473.0 | 59.3 | 835.6 | 26.1 | 0 | pass | 191 | 507 |
| `lcw_regs` | 3,699 | 2,462 | 292.9 | 66.1 | 396.9 | 21.1 | 0 | pass | 56 | 397 |

Every job routes every net with no DRC violation and meets setup and hold at
both corners. The counter-hypothesis unit grew by 22%, against the half or
more that the review expected without shared level products, and the LLR
unit by 68%. The top's own wiring between the units is laid out only by
`make pnr-block` (see the known issues), so the report names it as not laid
out. The units compose because every output between units is a register
output and the one excepted port has a split budget in `syn/lcw_top_mimo.sdc`.
The time of `lcw_llr` adds its equivalence rerun (219 s) to the job's 1,755 s,
and its memory is the rerun's peak.

## Known issues

- Two 1024-QAM mixes miss the accuracy target of 2% of the clip
  (`make accuracy`). Multi-user 4x4 with a 1024-QAM wanted layer and three QPSK
  interferers reaches 3.84% at 36 dB, because the wanted column is projected
  last, so its R(3,3) is small, and the QPSK columns set the group shift. Samples
  saturated at 8 times full scale with 2x2 1024-QAM reach 64.9%, because the
  distances saturate and many LLRs come out with magnitude 1. Release 1.0 never
  measured that case, and its widths give 49.9% on saturated 256-QAM. Two width
  changes were tried: two more bits of scaled channel (kept, with which the
  single-user and 2x2 multi-user QPSK mixes measure 0.25% and 1.30%), and distances
  saturated at 21 bits with a PED shift of 16, which made the multi-user mixes
  worse (3.77% and 8.44%) and was not kept. The model's analysis shows that two
  further bits of scaled channel with 24-bit distances and 30-bit metrics would
  meet every mix, at the cost of every datapath width.
- The QR reconstruction bound of `doc/detection.rst` is 2.5 units of the scaled
  channel in 1.1, where 1.0 stated 2, because the scaled channel has four times
  the range against the same Q1.15 columns. The model's largest error over
  240,042 random groups is 2.08, on a weak rank-3 channel.
- Under output backpressure the block now admits fewer REs than 1.0 did in the
  modes that leave a spare beat cycle per slot, because every refused beat adds
  to the lag count whatever the group size. With `i_llr_tready` held high
  nothing changes. The 64 output buffer entries no longer fill at the top
  level, and only the packer's own formal harness in simulation reaches a full
  buffer.
- The LLR unit's x2 decision compares two sums of two PEDs in one stage,
  against the design's timing rules (`doc/design.rst`, stage timing). A first
  version with two levels of such compares missed the whole-block synthesis by
  89 ps. The single level now meets it by 12 ps at the layout estimate and the
  `lcw_llr` layout by 170.6 ps.
- `make pnr-block` was not run for 1.1. Its one try on release 1.0 (942,612
  cells) finished synthesis, floorplan and placement, then the kernel killed
  the layout in clock tree synthesis for lack of memory at 9,360 MB, 5,614 s into
  the job, with -597 ps of hold left on the aligner's input registers. The 1.1
  block is 1,223,263 cells. So the wiring between the units is not laid out, and
  no whole-block layout figure exists. The unit layouts and the registered unit
  boundaries stand in for it.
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
- A job in groups of one RE runs at 4 cycles per RE once its records are in
  the store, because a record takes four reads of the store. The rate and the
  conditions for full rate are stated in `doc/interface.rst`.
- The specification does not say which layer order a fill RE takes, because it
  has no channel group. The gating monitor accepts any order of the job's
  modulations that explains every gate of such an RE.
- When both input streams start together, the first job loses one slot because
  no record is loaded ahead yet. The rate is 3.000 from then on.
- If every job context holds a job whose start beats were lost, no further job
  can be committed until software flushes (stated in `doc/interface.rst`). The
  block keeps answering on every port and raises RX_START or CH_START, so this
  is a stall that the documented recovery ends, not a hang.
- Mutant m04 (`dv/mutants/table.tsv`, in the channel receiver) survives and is
  open. Since every job start clears silent dropping, the start beat that its
  branch leaves on the bus is taken as a start before the value it sets is
  read, so it is believed equivalent for every source that keeps the
  AXI4-Stream rules, which no test can break. No proof with those rules has
  been tried on the current design (`doc/test_plan.rst`, Formal proofs).
- The two allowed mutant waivers are used by m05 and m21. Mutants m02, m14,
  m22, m26 and m30 left the table because their lines are gone, and the draw
  script added m31 to m35 in their place.
- The formal proof of the controller runs at reduced tap offsets, credits and
  flush length. The eight contexts cannot be reduced, because their count is a
  package constant.
- The packer and aligner proofs are bounded (24 and 18 cycles from reset),
  because PDR did not close on them within a CI run. They reach a few groups
  and one flush in the packer and the first REs in the aligner. Longer runs
  and context reuse are checked only by the same properties in simulation
  (`doc/test_plan.rst`, Formal proofs). The packer proof of 1.1 took about 11
  minutes on a loaded machine against the 20-minute limit of `make formal`.
- The aligner proof assumes that a context is not reused while the channel
  receiver still owes groups of the context's old job, because a group names
  its job only by context.
- The synthesized netlist runs one top-level case (`make netlist-test`), not the
  whole suite, with the test enable low and without the clock-gating monitor,
  which binds into `lcw_clock_gate`.
- The top-level testbench draws its random choices per process, so a new
  process or static initializer in `dv/top/tb_top.sv` changes which cycle
  alignments a seed reaches. The flush-edge tests (`top_flush_edge_*`) pin the
  alignments that the random flush found.
- The elaboration check reports a same-edge warning wherever a signal reaches the
  clock-gate wrapper's enable, because the wrapper is a black box there.
