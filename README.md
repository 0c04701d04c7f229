# Longclaw-MIMO

Longclaw-MIMO is a soft-output 4x4 MIMO detector for a 5G NR and LTE modem. It
takes received vectors and channel estimates on two AXI4-Stream inputs, factors
each channel group with a sorted QR, runs a fixed-complexity tree search with
counter-hypotheses per resource element (RE), and sends 8-bit max-log LLRs on an
AXI4-Stream output, one RE every three cycles at a constant latency. Software
configures jobs through an AXI4-Lite register window. The design is
SystemVerilog on one clock and targets ASAP7 at 400 MHz.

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
  change to the schedule (`doc/design.rst`, Clock gating).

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
run outside CI.

## Measured results

| Figure | Target | Measured | Make target (test) |
| --- | --- | --- | --- |
| Admission rate, rank 4, groups of 6, L total 24 | 3 cycles per RE | 3.000 | `make test` (`top_rate`) |
| Admission rate, ten mixed jobs of 12 REs | 3 cycles per RE | 3.000 | `make test` (`top_jobs`) |
| Latency, handshake to last LLR beat, every RE and mode | identical, at most 160 | 137 | `make test` (`top_r1_qpsk`, `top_sfbc`, `top_rate` and others) |
| Channel-group latency at the ports | at most 200 | 112 to 114 | `make test` (`top_rate`) |
| QR unit latency, group to record written | at most 200 | 107 | `make test` (`qr`) |
| QR rate | one group per 18 cycles | 18.0 | `make test` (`qr`, `top_zero_qr`) |
| BER gap to exact max-log ML at 1e-2, 4x4 16-QAM | 1.0 dB | 0.34 dB | `make ber` |
| BER gap to exact max-log ML at 1e-2, 2x2 256-QAM | 1.0 dB | 0.12 dB | `make ber` |
| Mean absolute LLR error, fixed point against float | 2% of clip | 0.47% | `make accuracy` |
| Constrained-random top-level REs per run, ten seeds | 20,000 | about 24,600, bit-exact | `make test` (`top_random_*`) |
| Clock-gate open cycles, every gate and RE, against the gating rule | exact | exact in every top-level test | `make test` |
| Line and branch coverage of the RTL | 90% | 98.0% and 96.6%, 229 of 229 cover points | `make coverage` |
| Controller ordering proof at small sizes | proved | unbounded proof passes | `make formal` |
| Packer order, framing, hold and credit proof at small sizes | proved | passes, bounded at 24 cycles (18 with TDATA) | `make formal` |
| Aligner framing and pairing proof at small sizes | proved | passes, bounded at 18 cycles | `make formal` |
| Mutants (30 one-line faults) | killed, proved equivalent, or at most two waived | 24 killed, 3 proved equivalent, 2 waived, 1 open | `make mutants` |
| Synthesized netlist, jobs case at 70% valid and ready | bit-exact | bit-exact, 144 LLR beats, 19 s | `make netlist-test` |
| Synthesized netlist from unknown registers, control outputs after reset | known on every cycle | all known, 5 s | `make netlist-reset` |
| Whole block at 2500 ps, slow corner, layout estimate | no negative slack | +4 ps, 940,667 cells, 144,585 um2, 752 clock gates | `make synth` |
| Whole block at 2500 ps, slow corner, the netlist's own timing | no negative slack | -314.6 ps | `make synth` |

The BER and accuracy figures come from the bit-exact model, which the RTL
matches on every top-level case. The channel-group figure at the ports includes
the aligner and the record load, and exceeds the plan's internal budget of 110
cycles, not the limit.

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

## Known issues

- `make pnr` has not yet been run on the plan of whole units, so the layout
  table above has no figures.
- The whole block meets 2,500 ps only by the synthesis tool's layout estimate.
  The synthesized netlist's own timing, with ideal clocks and unbuffered
  high-fanout nets, is -314.6 ps (`make synth`, `build/syn/lcw_top_mimo/paths.txt`),
  and this figure moves by about 100 ps from one synthesis run to the next.
  Paths inside the QR pivot (-314.6) and projection (-232.5) steps, the QR
  scaling (-144.3), the LLR unit's minimum trees (-284.6), the rotation unit
  (-135.7), the lane pipelines of the redetection banks (-154.0) and the RX
  receiver (-127.7) are closed by the layouts of those modules. Paths that cross
  from one module into another are covered by no layout and stay negative: the
  counter-hypothesis unit into the redetection banks (-224.7), the controller
  into the LLR unit's combining datapath (-162.0), the QR pivot into the
  projection (-145.7), and the LLR unit into its scalers (-88.5). They need
  registers at the module boundaries.
- The lane pipeline (`rtl/lcw_lane_pos.sv`) keeps a three-input add in each of
  its second and third stages, against the design's timing rules
  (`doc/design.rst`, stage timing). A ninth stage would split them, but the
  redetection banks need the pipeline's latency to be 2 modulo 3, and 11
  stages do not fit in the counter-hypothesis unit's 54 cycles. The lane
  pipeline's layout meets setup by 152 ps at the slow corner.
- Clock gating costs area. Gating each lane keeps synthesis from sharing the
  slot values (observation, R diagonal and level products) across the eight
  lanes, so the lower stages grow by about 9% and the whole block by about 3%.
  An idle lower stage (2x2, rank 2 or 3) still clocks each candidate through
  its input and wait registers to keep the latency. The sideband stores, the
  top stage's slot-value store, and the counter-hypothesis unit's list minimum,
  delay lines, group reductions and decision are not gated.
- The specification does not say which layer order a fill RE takes, because it
  has no channel group. The gating monitor accepts any order of the job's
  modulations that explains every gate of such an RE.
- When both input streams start together, the first job loses one slot because
  no record is loaded ahead yet. The rate is 3.000 from then on.
- If every job context holds a job whose start beats were lost, no further job
  can be committed and only a flush recovers (stated in `doc/interface.rst`).
- Mutant m04 (`dv/mutants/table.tsv`, in the channel receiver) survives. It
  is believed equivalent for any source that keeps the AXI4-Stream rules, which
  no test can break. eqy cannot assume those rules, and the miter that does
  (`dv/mutants/equiv.sh m04`) does not close within 30 minutes, so it is
  neither killed nor proved. The two allowed waivers are used by m05 and m21.
- The formal proof of the controller runs at reduced tap offsets, credits and
  flush length. The eight contexts cannot be reduced, because their count is a
  package constant.
- The packer and aligner proofs are bounded (24 and 18 cycles from reset),
  because PDR did not close on them within a CI run. They reach a few groups
  and one flush in the packer and the first REs in the aligner. Longer runs,
  a full output buffer and context reuse are checked only by the same
  properties in simulation (`doc/test_plan.rst`, Formal proofs).
- The aligner proof assumes that a context is not reused while the channel
  receiver still owes groups of the context's old job, because a group names
  its job only by context.
- The synthesized netlist runs one top-level case (`make netlist-test`), not the
  whole suite, and without the clock-gating monitor, which binds into
  `lcw_clock_gate`.
- The elaboration check reports a same-edge warning wherever a signal reaches the
  clock-gate wrapper's enable, because the wrapper is a black box there.
