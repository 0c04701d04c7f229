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
(`syn/config.mk`) and one set of constraints (`syn/lcw_top_mimo.sdc`), because
the whole block is far over the flow's cell limit. A unit over the limit is taken
as its sub-modules, and its own logic at a reduced size where a parameter sets
one (for example `lcw_lower:LANES=2`), as the plan in `syn/syn.mk` lists.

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
| Line and branch coverage of the RTL | 90% | 97.5% and 96.5% | `make coverage` |
| Controller ordering proof at small sizes | proved | unbounded proof passes | `make formal` |
| Packer order, framing, hold and credit proof at small sizes | proved | passes, bounded at 24 cycles (18 with TDATA) | `make formal` |
| Aligner framing and pairing proof at small sizes | proved | passes, bounded at 18 cycles | `make formal` |
| Mutants (30 one-line faults) | killed, proved equivalent, or at most two waived | 24 killed, 3 proved equivalent, 2 waived, 1 open | `make mutants` |
| Synthesized netlist, jobs case at 70% valid and ready | bit-exact | bit-exact, 144 LLR beats | `make netlist-test` |
| Synthesized netlist from unknown registers, control outputs after reset | known on every cycle | all known but `o_llr_tlast` | `make netlist-reset` |
| Whole block at 2500 ps, slow corner, layout estimate | no negative slack | +7 ps, 939,780 cells, 144,445 um2, 752 clock gates | `make synth` |

The BER and accuracy figures come from the bit-exact model, which the RTL
matches on every top-level case. The channel-group figure at the ports includes
the aligner and the record load, and exceeds the plan's internal budget of 110
cycles, not the limit.

## Known issues

- `make pnr` does not lay out the own logic of the QR unit, the
  counter-hypothesis unit, the LLR unit and its combining datapath, which stay
  over the flow's 40,000-cell limit and have no size parameter that brings them
  under it. The lower and top stages, the list trees and the redetection banks
  are laid out at reduced sizes (`syn/syn.mk`), and the other sub-modules whole.
  The counter-hypothesis group reduction with four tree positions
  (`lcw_chyp_group:TREE_POS_N=4`) has 46,599 cells, so it is not laid out. The
  reduced jobs and the sub-modules whose RTL changed with the clock gating and
  the re-pipelining were laid out again, and each of them routes with no
  violation, meets setup and hold at both corners and is proved equal to its
  RTL. The other jobs of the plan (the delay lines, the sideband FIFO and the
  units taken whole) were not run again on this RTL.
- Timing of the whole block at 400 MHz is shown only by the synthesis tool's
  layout estimate. The synthesized netlist's own timing, with ideal clocks and
  unbuffered high-fanout nets, is -293.5 ps for the whole block (`make synth`).
  Its worst paths are inside the LLR unit's combining minimum trees (-294 ps),
  the QR unit's pivot and projection steps (-234 ps) and from the controller
  into the combining datapath (-209 ps). In the counter-hypothesis unit the
  worst is -71 ps, from a redetection pipeline's output through the next pass's
  operand select into its first stage. Every sub-module laid out alone meets
  setup.
- The lane pipeline (`rtl/lcw_lane_pos.sv`) keeps a three-input add in each of
  its second and third stages, against the design's timing rules
  (`doc/design.rst`, stage timing). A ninth stage would split them, but the
  redetection banks need the pipeline's latency to be 2 modulo 3, and 11
  stages do not fit in the counter-hypothesis unit's 54 cycles. The lane
  pipeline's layout meets setup by 152 ps at the slow corner (`make pnr
  JOB=lcw_lane_pos`).
- Candidate paths are clock-gated only in the LLR unit. The search lanes and idle
  lower stages are not gated yet.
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
- The elaboration check reports a same-edge warning wherever a signal reaches the
  clock-gate wrapper's enable, because the wrapper is a black box there.
