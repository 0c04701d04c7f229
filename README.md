# Longclaw-MIMO

Longclaw-MIMO is a soft-output 4x4 MIMO detector for a 5G NR and LTE modem. It
takes received vectors and channel estimates on two AXI4-Stream inputs, factors
each channel group with a sorted QR, runs a fixed-complexity tree search with
counter-hypotheses per resource element (RE), and sends 8-bit max-log LLRs on an
AXI4-Stream output, one RE every three cycles at a constant latency. Software
configures jobs through an AXI4-Lite register window. The design is
SystemVerilog on one clock and targets ASAP7 at 400 MHz.

This is release 1.0, which the VERSION register reads as 0x00010000. It holds
every unit and feature below. The results table gives the figures of the
release's sign-off run, each with the make target that measured it, and the
known issues at the end list what that run did not show.

```
 s_axis_ch (256b) --> lcw_align --> lcw_qr --(factorization store, 16 records)--+
 s_axis_rx (128b) --> lcw_align -----------------------------------------------+--> lcw_rot
 lcw_rot --> lcw_top --> lcw_lower x3 --> lcw_chyp --> lcw_llr --> lcw_pack --> m_axis_llr (128b)
 s_axil <--> lcw_regs <--> lcw_ctrl (contexts, credits, slot line, flush)
```

## Features

- Single-user spatial multiplexing at rank 1 to 4, multi-user detection with the
  wanted layer on top of the tree, LTE SFBC with two transmit ports, and 2x2
  operation, chosen per job.
- QPSK, 16-QAM, 64-QAM and 256-QAM, per layer.
- Sorted QR of the real-valued channel with a per-job ordering rule, an inverse
  square root from a seed table and two Newton steps, and a 16-record
  factorization store.
- Early-pruned fixed-complexity search with a per-parent L vector of up to 24
  candidates, a flip path for every sent bit, and max-log LLRs whose sign always
  matches the decision.
- Rank-1 maximal-ratio combining and SFBC combining by squared Euclidean
  distance.
- Eight job contexts, framing by count, and recovery from malformed, short and
  long jobs on both inputs without hanging.
- Software flush, and per-entry tags in the 64-entry output buffer.
- Clock gating of every candidate lane, re-detection lane, flip path and idle
  search stage, set per RE from its own job context and ordering, with no
  change to the schedule (`doc/design.rst`, Clock gating). 728 gates.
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
py3gpp, both served by PyPI). Layout goes unit by unit from one configuration
(`syn/config.mk`) and one set of constraints (`syn/lcw_top_mimo.sdc`). Every
unit is laid out whole, at full size and with the parameters of its instance,
as the plan in `syn/syn.mk` lists. `make pnr-block` takes the whole block
through the same steps, and `make boundary` checks that every output between
units comes straight from a register (`doc/design.rst`, Unit boundaries). Both
run outside CI. `make pnr PNR_PARALLEL=3 JOBS=3` lays out three jobs at a time on
three cores each.

## Measured results

The figures come from one sign-off run on commit 955482c. `.ci/run` ran with an
empty HOME in a fresh clone (lint, test, elab, coverage, formal and mutants).
`make synth`, `make netlist-test`, `make netlist-reset`, `make regress`,
`make ber`, `make accuracy` and `make gate-share` ran in a second fresh clone.
`make pnr` (`PNR_PARALLEL=3 JOBS=3`), `make boundary` and `make pnr-block` ran in
clones of 5f0c9f3 and 3b2d8dd, whose RTL differs from 955482c only by a
simulation-only assertion in `rtl/lcw_pack.sv` that synthesis does not read.
The `make pnr` clone was brought to 955482c before its `lcw_pack` job started.
Later commits add the tests `top_groups_split` and `top_err_ch_cut_stray`, which kills mutant m04, with a model change that cuts a channel packet at a start flag, and the rows that say so were measured then. Other later commits change only documentation.

| Figure | Target | Measured | Make target (test) |
| --- | --- | --- | --- |
| Admission rate, rank 4, groups of 6, L total 24 | 3 cycles per RE | 3.000 | `make test` (`top_rate`) |
| Admission rate, ten mixed jobs of 12 REs | 3 cycles per RE | 3.000 | `make test` (`top_jobs`) |
| Admission rate, a job in groups of one RE whose records are all in the store | at most 4 cycles per RE (`doc/interface.rst`) | 4.000 | `make test` (`top_groups_one`) |
| Admission rate across a single group of one RE between groups of two, records in the store | 3 cycles per RE (`doc/interface.rst`) | 3.000, measured after the sign-off run | `make test` (`top_groups_split`) |
| Latency, handshake to last LLR beat, every RE and mode | identical, at most 160 | 137 in all 59 runs that measure it | `make test` |
| Channel-group latency at the ports | at most 200 | 112 to 114 | `make test` (`top_rate` and others) |
| QR unit latency, group to record written | at most 200 | 107 | `make test` (`qr`) |
| QR rate | one group per 18 cycles | 18.0 | `make test` (`qr`) |
| BER gap to exact max-log ML at 1e-2, 4x4 16-QAM | 1.0 dB | 0.34 dB | `make ber` |
| BER gap to exact max-log ML at 1e-2, 2x2 256-QAM | 1.0 dB | 0.12 dB | `make ber` |
| Mean absolute LLR error, fixed point against float | 2% of clip | 0.47% | `make accuracy` |
| Top-level tests | all pass | 208 runs pass, no known failures (214 with `top_groups_split` and `top_err_ch_cut_stray`) | `make test` |
| Constrained-random REs per `make test`, ten seeds | 20,000 | 25,517, bit-exact | `make test` (`top_random_*`) |
| Constrained-random regression, 200 seeds outside `make test` (1101 to 1300) | bit-exact | 200 of 200 pass | `make regress` |
| Clock-gate open cycles, every gate and RE, against the gating rule | exact | exact in every top-level test | `make test` |
| Test enable high: every gate open in every cycle, outputs as with it low | bit-exact | pass | `make test` (`top_test_en_*`) |
| Line and branch coverage of the RTL | 90% | 98.1% and 97.2%, 229 of 229 cover points | `make coverage` |
| Controller ordering proof at small sizes | proved | unbounded proof passes | `make formal` |
| Packer order, framing, hold and credit proof at small sizes | proved | passes, bounded at 24 cycles (18 with TDATA) | `make formal` |
| Aligner framing and pairing proof at small sizes | proved | passes, bounded at 18 cycles | `make formal` |
| Mutants (30 one-line faults) | killed, proved equivalent, or at most two waived | 25 killed, 3 proved equivalent, 2 waived, measured after the sign-off run | `make mutants` |
| Outputs between units straight from a register | every unit | 12 of 12 jobs, one port excepted (`doc/design.rst`) | `make boundary` |
| Synthesized netlist, jobs case at 70% valid and ready | bit-exact | bit-exact, 17 s | `make netlist-test` |
| Synthesized netlist from unknown registers, control outputs after reset | known on every cycle | all known, 6 s | `make netlist-reset` |
| Whole block at 2500 ps, slow corner, layout estimate | no negative slack | +4 ps, 942,612 cells, 144,775 um2, 728 clock gates | `make synth` |
| Whole block at 2500 ps, slow corner, the netlist's own timing | no negative slack | -415.1 ps, every negative path inside one unit | `make synth` |
| Every unit laid out whole: routed, no DRC, setup and hold at WC and BC, equivalent | every job | 12 of 12 jobs pass (table below) | `make pnr` |
| Whole block laid out | routed and equivalent | not finished: stopped in clock tree synthesis after 5,614 s, peak 9,360 MB (known issues) | `make pnr-block` |

The BER and accuracy figures come from the bit-exact model, which the RTL
matches on every top-level case. The channel-group figure at the ports includes
the aligner and the record load, and exceeds the plan's internal budget of 110
cycles, not the limit.

The netlist's own timing has ideal clocks and no buffers on its high-fanout
nets. Every negative path in it lies inside one unit, and that unit's layout
meets setup there: the LLR unit's minimum trees and scalers (-415.1 ps in the
netlist, +256.3 ps in the `lcw_llr` layout), the QR pivot, projection and
scaling steps (-262.6, +248.1 in `lcw_qr`), the counter-hypothesis unit into
its redetection banks (-235.5, +221.3 in `lcw_chyp`) and the rotation unit
(-131.6, +349.3 in `lcw_rot`). No path crosses from one unit into another.

### Clock gating

The share of lane-cycles that the gates hold closed, out of the 1,984
lane-cycles of the search path's lane gates per RE, with 64-QAM on top
(`make gate-share`, test `top_gate_share`, 12 REs a class). Rank-1 and SFBC REs
open no lane gate, a share of 1.000.

| Mode | L total 8 | L total 20 | L total 24 |
| --- | --- | --- | --- |
| Single-user rank 2 | 0.768 | 0.502 | 0.413 |
| Single-user rank 3 | 0.672 | 0.358 | 0.253 |
| Single-user rank 4 | 0.552 | 0.190 | 0.069 |
| Multi-user rank 4 | 0.670 | 0.307 | 0.186 |
| 2x2 single-user | 0.768 | 0.502 | 0.413 |
| 2x2 multi-user | 0.783 | 0.517 | 0.428 |

### Layout

`make pnr` runs the plan of `syn/syn.mk` from one configuration
(`syn/config.mk`) and one set of constraints (`syn/lcw_top_mimo.sdc`), and
`syn/pnr_report.py` prints the table. Each unit of `lcw_top_mimo` is one job,
laid out whole with the parameters of its instance, and the three lower stages
are one job each (`lcw_lower:STAGE=1` to `3`), because their netlists differ.
Settings that only a large unit needs, such as its time-out, are keyed on the
unit in `syn/config.mk`. The report fails on any module of the design that no
job covers. The top itself holds only the wiring between the units, which only
`make pnr-block` lays out, and the report says so until that run has passed on
the current RTL. Slacks are in ps at 2,500 ps, at the slow (WC) and fast (BC)
corners. Time is the wall time of the whole job (synthesis, layout, checks and
equivalence), and memory is the peak of its largest process.

| Job | Cells | Setup WC | Hold WC | Setup BC | Hold BC | DRC | Equivalence | Time (s) | Peak memory (MB) |
| --- | ---: | ---: | ---: | ---: | ---: | ---: | --- | ---: | ---: |
| `lcw_chyp` | 366,169 | 221.3 | 37.0 | 929.9 | 15.4 | 0 | pass | 3,769 | 8,041 |
| `lcw_qr` | 135,251 | 248.1 | 62.9 | 913.2 | 17.4 | 0 | pass | 1,965 | 4,665 |
| `lcw_llr` | 139,320 | 256.3 | 35.2 | 937.2 | 13.1 | 0 | pass | 2,939 | 6,186 |
| `lcw_lower:STAGE=1` | 72,525 | 628.1 | 25.4 | 1110.8 | 13.2 | 0 | pass | 707 | 2,791 |
| `lcw_lower:STAGE=2` | 72,527 | 349.4 | 29.9 | 990.5 | 10.5 | 0 | pass | 524 | 2,706 |
| `lcw_lower:STAGE=3` | 72,525 | 608.6 | 33.9 | 1097.1 | 14.3 | 0 | pass | 845 | 2,829 |
| `lcw_top` | 42,345 | 277.6 | 31.8 | 940.6 | 12.6 | 0 | pass | 757 | 1,371 |
| `lcw_rot` | 40,086 | 349.3 | 62.9 | 974.7 | 26.5 | 0 | pass | 629 | 1,364 |
| `lcw_align` | 7,761 | 261.3 | 54.8 | 386.1 | 19.2 | 0 | pass | 304 | 824 |
| `lcw_pack` | 13,284 | 113.6 | 52.6 | 180.8 | 18.4 | 0 | pass | 357 | 537 |
| `lcw_ctrl:TAP_LLR=116` | 10,670 | 570.5 | 65.0 | 860.5 | 26.5 | 0 | pass | 276 | 438 |
| `lcw_regs` | 2,462 | 320.9 | 41.4 | 415.9 | 14.9 | 0 | pass | 190 | 391 |

Every job routes every net and passes. The jobs ran three at a time on three
cores each, in 4,499 s for the plan. The top's own wiring between the units is
laid out only by `make pnr-block` (see the known issues), so the report names
it as not laid out. The units compose because every output between units is a
register output and the one excepted port has a split budget in
`syn/lcw_top_mimo.sdc`.

## Known issues

- `make pnr-block` was tried once on the whole block (942,612 cells). Synthesis,
  floorplan and placement finished. In clock tree synthesis the hold repair had
  inserted 42,069 buffers and still left -597 ps of hold on the aligner's input
  registers, whose inputs have a minimum delay of 0 against the block's deep
  clock tree, when the kernel killed the layout process for lack of memory at
  9,360 MB, 5,614 s into the job, while other checks shared the 23 GB machine. So
  the wiring between the units is not laid out, and no whole-block layout
  figure exists. The unit layouts and the registered unit boundaries stand in
  for it.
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
  slot values (observation, R diagonal and level products) across the eight
  lanes, so the lower stages grow by about 9% and the whole block by about 3%.
  The ungated lane output registers of the top and lower stages add about 536
  registers per unit. An idle lower stage (2x2, rank 2 or 3) still clocks each
  candidate through its input and wait registers to keep the latency. The
  sideband stores, the top stage's slot-value store, and the
  counter-hypothesis unit's list minimum, delay lines, group reductions and
  decision are not gated.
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
- The two allowed mutant waivers are used by m05 and m21.
  Mutant m14 left the table because its line (the reset of the controller's
  flush counter) is gone, and the draw script added m31 in its place.
- The formal proof of the controller runs at reduced tap offsets, credits and
  flush length. The eight contexts cannot be reduced, because their count is a
  package constant. Under a load average of about 70 it needed 576 s against
  the 1,200 s limit of `make formal`.
- The packer and aligner proofs are bounded (24 and 18 cycles from reset),
  because PDR did not close on them within a CI run. They reach a few groups
  and one flush in the packer and the first REs in the aligner. Longer runs,
  a full output buffer and context reuse are checked only by the same
  properties in simulation (`doc/test_plan.rst`, Formal proofs). The packer's
  new assertion that no group is written from a flush cycle runs in simulation
  only.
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
