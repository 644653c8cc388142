# Felsite-SCL

Felsite-SCL is a 5G NR control-channel polar codec block in Verilog-2005. It
runs CRC-aided successive-cancellation list decoding at list size 8 for mother
codes of 32 to 1,024 bits, and a scheduler places every decode on an engine at
admission, so the cycle on which each answer appears is known before the job
starts. A polar encoder with rate matching streams coded bits to the
modulator. Firmware drives the block through descriptor rings in memory and an
AXI4-Lite register file.

```
 s_axil ──► fsl_regs ◄──────────────────────────────────── irq
              │ ring indices, credits
 m_axi ◄──► fsl_dma ──► descriptors ──► fsl_sched ──────────────┐
              ▲          (job queue 64, own fsl_construct,       │ load and decode
              │           latency cache, admission)              │ start pulses
              └── records ◄── fsl_dec × ENGINES ◄── fsl_ratercv ◄┘
                              (fsl_construct, fsl_pe,     ▲
                               fsl_psum, fsl_path,        │
                               fsl_crc, sequencer)    fsl_llr_buf ◄── s_axis_llr
 slot_time, symbol_strobe ──► timer registers ──► fsl_sched, fsl_regs, fsl_enc

 fsl_dma ──► encode descriptors, payloads ──► fsl_enc ──► m_axis_enc
   ▲          (queue, start gating, front end,   │
   └── records (merged in fsl_sched) ◄─────────── back end)
```

The interface (ports, registers, descriptors, records, rings, timing and the
latency formula) is specified in `doc/interface.rst`, the microarchitecture and
the exact decoding arithmetic in `doc/architecture.rst`, and the design review
with its covering tests in `doc/design_review.rst`. The register header for
software is `sw/fsl_regs.h`.

## Status

This is release 1.0 of the block. Both builds contain every unit and feature
of the block's requirements, `make ci` passes with no known failure, and the
`ID` register reads version 1.0. Every input port reaches a flop through at
most four cells, because the block registers its inputs at its edge (`rst`,
the AXI4-Lite requests, the memory port's read data and write responses, the
LLR stream, and output buffers behind the memory port's and the encoder
stream's readies). Every module of the block is laid out cleanly by
`make pnr`, whole or at a stated reduced size, except the logic that the tops
and the scheduler, engine and encoder hold around their parts, which is too
large to lay out here and is timed by `make synth-top` (see Known issues). On
the released RTL both tops are synthesized and timed (`make synth-top`) and
the reduced UE netlist passes `make gates`.

## Features

Built and tested in both builds, the UE build (two engines, N up to 512,
downlink) and the gNB build (one engine, N up to 1,024, uplink):

- Decoder engine (`rtl/dec`): 64 min-sum PEs per path for all list paths in
  lockstep, 8-bit saturating LLRs, per-path LLR banks with large stages in
  single-port RAM, lazy copy through pointer tables, rate-0, repetition,
  rate-1 and single-parity-check nodes of up to 64 leaves (the engine cases
  reach 16 leaves in rate-1 and single-parity-check nodes), a two-stage
  pipelined 2L-to-L selector, 12-bit saturating metrics normalized to a
  minimum of zero, CRC and parity-check bit handling with a CRC table read in
  leaf order and a lazy store of decided bits, an RNTI list of up to four
  entries matched at read-out, and an LFSR recheck. A path that fails an
  unmasked CRC bit keeps its slot, is marked failed and is left out of the
  final choice rather than refilled, so that the CRC keeps its protection
  against false alarms. At L = 8 the list spends log2 L = 3 CRC bits, which
  leaves 21 bits for detection with DCI (CRC24 with 16 RNTI-masked bits, one
  listed RNTI, 19 with four) and BCH, 8 with UCI CRC11 and 3 with UCI CRC6
  (interface specification, CRC bits and the result). The engine takes list
  sizes 2, 4 and 8 and N from 8 to `DEC_N_MAX`. Every decode ends on exactly
  `dec_start + T_core + T_out` cycles, whatever the data.
- Code construction in hardware (`fsl_construct`): N, the frozen set from the
  generated 1,024-entry reliability table with puncturing and shortening
  pre-freezing, parity-check positions, the input interleaver, the leaf map,
  the node schedule and the latency terms, in a run time that is a fixed
  function of the configuration.
- Job path and top level (`rtl/job`, `rtl/fsl_top.v`): register file and
  rings, descriptor fetch with eight reads outstanding, occasion buffers with
  release by watermark, PDCCH descrambling and rate recovery in REG order at
  16 LLRs per cycle, and the scheduler with start-tick gating, decision
  cadence, LATE and DEADLINE refusals, engine choice and timestamps.
- Coded-bit deinterleaving of UCI jobs in the gNB build
  (`fsl_ratercv_triangle`): a 16-bank triangle store written by columns and
  read by rows, one beat of up to 16 cells a cycle, ahead of de-selection with
  repetition combining, puncturing and shortening. The gNB build admits UCI
  jobs, and the UE build refuses them `UNSUPPORTED`.
- Encoder (`rtl/enc`), the same unit in both builds: its own job queue and
  credits, descriptor checks, start gating on the tick with a latest start,
  payload reads into reserved slots, CRC with the RNTI mask, input
  interleaving and PC bits from a cached leaf map, the polar transform at 64
  bits per cycle, sub-block interleaving, bit selection with repetition,
  puncturing and shortening, the UCI coded-bit interleaver and the
  `m_axis_enc` stream.
- A Python fixed-point reference model (`dv/model/fslmodel`) that gives
  payload, status, metric, coded bits and every cycle figure, and generates
  the test vectors in `dv/tests/cases`.

## Layout

| folder | contents |
|---|---|
| `rtl/` | RTL, the include files `fsl_defs.vh` and `fsl_ram_macros.vh` (the RAM macro table), one `.f` file list per build (`fsl_ue.f`, `fsl_gnb.f`) and per unit group |
| `sw/` | register header for software (`fsl_regs.h`) |
| `dv/model/` | reference model and its tests |
| `dv/tb/`, `dv/sva/` | testbenches and bound SystemVerilog checkers |
| `dv/tests/cases/` | generated test vectors (`dec_*` engine cases, `top_*` top-level cases) and the points of the frame error rate runs (`fer_points.txt`) |
| `dv/formal/`, `dv/gates/` | SymbiYosys proofs, gate-level benches and macro models |
| `doc/` | interface specification, architecture, design review and measured results |
| `syn/` | elaboration, synthesis and timing scripts, the SDC and the layout configuration |
| `scripts/` | vector generators, table generators, FER, coverage, layout report and mutation scripts |

## Build and test

The tools are Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys,
Icarus Verilog 13 (for `make gates` only), and Python 3.11 with the packages
in `dv/model/requirements.txt` (`pip install -r dv/model/requirements.txt`).
The layout and gate-level targets need the OpenROAD flow scripts with the
ASAP7 platform (`FLOW_HOME`).

The test command is:

```
make ci
```

It runs six steps (lint, test, elab, coverage, formal and mutants), `JOBS`
jobs at a time within each (`nproc` by default). Formal runs beside test, then
lint beside elab, then coverage and mutants. It prints the wall and CPU time
of each step and ends with a `N passed, N failed` line over the six steps.
`bash .ci/run` installs the Python packages into `build/ci/venv` and then runs
`make ci`. The test flow, coverage rules and CI run times are described in
`doc/results.rst`.

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on every file list with a `// top:` line, and Verilator's lint warnings (style off) on every testbench and bound checker with the file set and parameters of each bench build, with the waivers of `rtl/lint_waivers.vlt` and `dv/lint_waivers.vlt`, each with its reason |
| `make test` | model tests (`test-model`, `test-scl`), unit benches (`test-common`, `test-construct`, `test-path`, `test-ratercv`, `test-enc-front`, `test-enc`, `test-llr-buf`), the engine bench on every `dec_*` case (`test-dec`) and the top-level bench on every `top_*` case (`test-top`), all with assertions on and from a random initial state on fixed seeds (a top-level case's seed is the `seed` line of its `cfg.txt`) |
| `make coverage` | merges the coverage data of the last `make test` run and reports line and branch coverage of the RTL per file and per build and the cover properties of `dv/sva`, and fails below 90% of either build's lines or branches, on a cover property never hit that `dv/tests/known_failures.txt` does not list, and on missing data (see `doc/results.rst`) |
| `make elab` | Yosys elaboration of every build, which fails on a latch, a combinational loop, or an undriven or multiply driven net |
| `make cases`, `make top-cases` | regenerate the committed vectors from the model (`make top-random-cases` writes only the seeded random top-level cases `top_random_*`) |
| `make sweep` | sweep every legal configuration through the model's schedule (schedule length, T_core, T_out) |
| `make test-dec-frames` | the engine against the model on 2,000 frames of the frame error rate configurations at their operating points (outside CI) |
| `make test-dec-random` | the engine against the model on 2,000 frames of random configurations, modes and list sizes near the waterfall (outside CI) |
| `make fer` | checks the frame-batched decoders against the models (`dv/model/tests/test_batch.py`), then runs the fixed-point model against the floating-point references at 20,000 frames a point on four processes (outside CI, about 40 minutes) |
| `make mutants` | re-runs every killed row of `dv/mutants.tsv` (deliberate one-line test bugs, each planted only in a copy of the tree, never in the product) against the test named in its row, the rows of one test sharing a copy with each fault behind a switch, and fails if one now survives or if a copy fails its tests with every fault off |
| `make formal-ci` | the formal step of `make ci`, with every unbounded SymbiYosys proof, the bounded ring, completion-side and scheduler checks at the depths in the table of Formal verification in `doc/results.rst`, and the covers that show those depths reached, `JOBS` runs at a time, one line per run with its result, depth and times |
| `make formal` | the runs of `make formal-ci` and the deeper runs outside CI: the k-induction and pdr runs of the ring, completion-side and scheduler harnesses, the decision contract's own runs, the deeper bounded runs and the longer covers |
| `make synth` | synthesis and static timing on ASAP7 (outside CI). `make synth-<unit>` runs one unit's list of runs, for example `make synth-pe` for `fsl_pe` and its parts |
| `make synth-gates` | the netlist of the reduced UE build that `make gates` checks, from the synthesis flow of `make synth` (outside CI) |
| `make gates` | gate-level checks of that netlist (outside CI). `gates-top` runs the top-level case `top_gates_loopback` on it in Verilator, and `gates-x` starts it from X in Icarus and checks every control output after reset (see `doc/results.rst`) |
| `make pnr` | layout of the unit runs in `PNR_RUNS` with the OpenROAD flow on ASAP7, one run after another (outside CI, hours). `make pnr-report` makes the table again from the runs already made (see `doc/results.rst`) |

## Measured results

Every figure comes from the make target named beside it. The details of each
run, the frame error rate curves, the formal runs, synthesis, the gate-level
checks and the layout runs are in `doc/results.rst`. The synthesis figures of
the engines and tops and the gate-level checks are of the present RTL.

| figure | value | target | measured by |
|---|---|---|---|
| UE blind search, 48 candidates at N = 512 with shared CCEs and PDCCH scrambling, first start tick to last completion | 28,046 cycles | 72,000 | `make test-top` (`top_blind_search_48`, `top_enc_stall_blind_search`) |
| gNB back-to-back UCI decodes at N = 1024, longest interval between completions | 1,676 cycles | 3,000 | `make test-top` (`top_gnb_back_to_back`) |
| predicted minus observed completion, every decode of every top-level case in both builds | 0 cycles | 0 | `make test-top` |
| jobs on schedule behind a job whose descriptor read was late by x cycles | same outcome and `OBSERVED` as on time, at most ceil(x / 28) - 1 jobs late | the same | `make test-top` (`top_late_*`) |
| engine done cycle, payload, status and metric against the model, every `dec_*` case in five builds | exact | exact | `make test-dec` |
| engine against the model on 2,000 frames at the frame error rate operating points (seed 1) | 2,004 of 2,004 equal | equal | `make test-dec-frames` |
| encoder streams against the model (DCI, BCH, UCI with PC bits, repetition, puncturing, shortening, loopback through the decoder) | exact | exact | `make test-top` (`top_enc_*`, `top_gnb_enc_*`) |
| encoder interval, first beats of DCI jobs k and k + 2 (N = 256, E = 216) | 9 cycles at most | 2I = 9 | `make test-top` (`top_enc_rate_32`) |
| fixed point at L = 8 against the floating-point CA-SCL decoder with exact f, Es/N0 gap at FER 1e-2 (DCI, UCI, short UCI) | 0.015, 0.095, 0.003 dB | 0.25 dB | `make fer` (seed 1) |
| line and branch coverage of the RTL, per build | 99.95 % and 99.86 % | 90 % | `make coverage` |
| mutants | 30 killed, 8 equivalent, 1 waived | 30 rows, at most 2 waived | `make mutants` |
| formal runs in CI, among them the completion ring lossless and ordered for decode and encode records and the scheduler's decision contract and launch, unbounded | 28 of 28 passed | all pass | `make formal-ci` |
| worst setup slack before placement at 480 MHz, UE and gNB engines | +730 ps, +789 ps | 0 | `make synth-dec` (as parts of `make synth-top`) |
| worst setup slack before placement at 480 MHz, UE and gNB tops, the worst path of each from a flop | +239 ps, +454 ps | 0 | `make synth-top` |
| cells from any input port to its first flop or to an output port, UE and gNB tops | 4, 4 | at most 4 (`SYNTH_INPUT_DEPTH_MAX`) | `make synth-top` |
| `.ci/run` on two cores, all six steps (an earlier tree; the present one took 23 minutes on four cores) | 50.2 minutes | 75 minutes (limit 100) | `make ci` under `.ci/run` |
| reduced UE netlist (one engine, N 128, L = 2): loopback case with a decode record and an encode stream | pass | pass | `make gates-top` |
| reduced UE netlist from X, every control output known after reset | pass | pass | `make gates-x` |
| layout runs with every net routed, no DRC and no negative slack at both corners | all 33 runs of `PNR_RUNS` (their table is in `doc/results.rst`) | every run of `PNR_RUNS` | `make pnr` |

## Known issues

Each line gives the issue and its reason. `doc/results.rst` gives the runs
behind them.

- `make pnr` has not run its whole list in one go. Its runs were made one or a few at a time, each in its own clone of the tree, and every one of its 33 runs has a clean row with the released RTL, configuration and SDC. `pe_cross_n512_l4` is left out of `PNR_RUNS`, because its die, set by its 12,964 ports, would need more memory in detailed routing than the machine's 23 GB (the run at L = 2 took 21.8 GB), and the cross-path logic is laid out at L = 2.
- Several parts are laid out only at reduced sizes or through their sub-units, because a layout run here holds at most 40,000 cells: `fsl_pe` through its node, path and cross-path modules (`fsl_pe_cross` at N = 32 and L = 2, 84,162 cells at the shipped L = 8), `fsl_psum` at N = 64, the channel buffer `fsl_dec_chbuf` at N = 256 (46,627 cells at N = 512), `fsl_sched_latency` at N = 256, `fsl_crc` at L = 2 and 4, and the record merge `fsl_sched_record` at a depth of 8 entries, which is legal for the module alone but not in the scheduler, which needs 16 (47,412 cells in the UE build). The logic that `fsl_top`, `fsl_sched`, `fsl_dec` and `fsl_enc` hold around their parts (the descriptor register of `fsl_sched`, for example) has no layout run, because the smallest of them, `fsl_sched` at one engine and `DEC_N_MAX` 128, has 108,734 cells. That logic is timed only by `make synth-top` (`doc/results.rst`, Modules in the layout runs).
- `make gates-top` runs one case on the netlist in a two-state simulator that starts every flop and macro word at a random value drawn from the case's seed, so an unknown left by reset is seen only by `make gates-x`, which runs 600 cycles without traffic.
- Only the reduced UE build (one engine, `DEC_N_MAX` 128, L = 2) is checked at gate level. The shipped netlists (1.2 million cells for the gNB top and 2.1 million for the UE top, `make synth-top`) are too large to simulate here, and the gate-level bench runs without the bound checkers, which read RTL signals.
- The scheduler's "predicted completion equals the actual one" is proved unbounded in two parts that meet at the commit of a job (`fsl_sched_decide-prove`, `fsl_sched_issue-prove`), but only at small sizes: durations and budgets below 16 cycles, strobes at most 16 cycles apart, a two-entry load-start queue built as registers, and the latency unit's figures assumed. The `fsl_sched` glue between the parts is checked from reset only to depth 12, because no deeper whole-scheduler run has passed (`doc/results.rst`, Formal verification).
- The whole-path ring proofs (`fsl_ring-prove`, `fsl_ring_enc-prove`) have not been run on the committed harnesses, so the fetch unit's contract, on which the unbounded completion-side proofs rest, is checked from reset to depth 17 only (two descriptors of each ring). The completion-side proofs also rest on folding record bits that are only ever written with zero, and the encode order rule is proved against a stand-in of the encoder, not the encoder's own record order.
- The decode result credit that a late job's reservation holds, and with it the bound of the scheduler's load-start list, is checked in simulation only (`fsl_top_credit_chk` and `a_pending_room` in every top-level case), because no proof covers it. The ring proofs tie the hold inputs to zero, and the launch proof keeps a two-entry list.
- The lazy-copy proof runs at N = 32, where no stage bank is held in SRAM, so the SRAM banks' ownership is checked in simulation only (the engine bench's ownership shadow).
- The sequencer's F and G strobes are registered once per path, as the stage RAM controls are, so each copy drives the enables of one path of `fsl_pe` only. The `op` and `stage` fields of the running instruction still reach every path from one register each (in the last `make synth-dec` runs the worst path of the UE engine ran from the CRC table's scan to a row macro, and that of the gNB engine through the selector, but earlier runs had them start at the stage register and the channel buffer's read register), and no engine has been laid out, so the fan-out after placement is not measured.
- The deinterleaver's read side and the CRC row table decode their macro controls in their own cycle, and both meet the clock before placement in their synthesis runs (`make synth-job`, `make synth-crc`). The occasion buffer, which did the same from its stream port, now registers each stored beat with its bank enable and word address and writes it into its macros on the next cycle, so `s_axis_llr_tdata` drives only flops.
- Memory that answers a record write later than 4I - 1 cycles after its address handshake paces a long encode run below 2I (interface specification, Encode timing), because the record writer keeps four writes outstanding.
- An encode `BUS_ERROR` record can pass the `DONE` record of an earlier started encode job, as the specification states, because holding the failed job until the jobs ahead have streamed would leave its payload slot taken and refuse later jobs `LATE` (design review). The encoder's `DONE` records and every decoder engine's results keep issue order.
- When an encode job's payload read address waits behind another address that `m_axi_arready` holds, the top-level bench checks the job's `START_OFFSET` only against the window from that address's first cycle to its own, because the cycle on which a payload slot frees depends on the encoder's front end, which the ports do not show. Otherwise it checks the exact start.
- The FER target names py3gpp's floating-point list decoder, which py3gpp 0.6.0 does not have, so the project's floating-point CA-SCL decoder stands in (`make fer` measures against it only).
- Four mutants that change a reset value (`m004`, `m006`, `m026`, `m034`) are shown equivalent by a SymbiYosys miter from reset, not by eqy or mcy, because eqy compares combinational logic between matched registers and cannot equate different reset values.
- `make coverage` merges whatever data the test runs left, so after an RTL change it must follow a full `make test`.
- The late-job exceptions of an old tick or schedule term (more than 2^(CYCLE_W - 2) cycles) and late jobs after idle gaps are run at the 16-bit test counter in the UE build only (`top_late_*_w16`), because the shipped counter's limit of 2^30 cycles is out of reach of simulation.
- With a 16-bit cycle counter, about 1,000 decisions C_SCH apart on one tick without a strobe make the deadline compare wrap (2^26 decisions with the shipped 32-bit counter).
- The top-level bench checks `irq` on every cycle against its own shadow of the interrupt state, except while a possible `LLR_OVERFLOW` is the only enabled cause, from the cycle that bit could be set until a read of `ERROR` or `IRQ_STATUS` shows it, because whether an over-long occasion sets it depends on the release watermark, which the ports do not show (20 cycles over the committed cases).
- The top-level bench tells encode descriptor reads from payload reads by the encode ring's address range, so cases must not place payloads inside that ring. Every committed case follows this rule.
- The register-file wrappers `fsl_ram_1r1w` and `fsl_ram_sp_packed` rely on two properties of the platform's register files that come from the project's macro models (`dv/gates/fsl_macro_models.v`) and not from the platform, whose behavioural model of these macros has one port and no mask: a read of a word written on the same edge returns the old word, and a mask bit of one enables the write of its bit. Every write of the packed wrapper depends on the first.
- The engine's schedule store still maps to `fakeram_64x20`, which is 5.32 um wide, narrower than the 5.4 um pitch of the platform's M5 power straps, so the power grid reaches such a macro only where its placement puts a strap of each net over it. No layout run contains `fsl_dec` whole, so no run of `make pnr` depends on it, but a layout of an engine would.
- The top-level bench keeps armed read-error injections across a reset, and its ring checker matches records to jobs by `TAG`, so cases must not read one payload address again after a reset or reuse an open decode `TAG`. Every committed case follows both rules.
- On the second clock edge after power-up, before the block's registered reset reaches the engines, an engine can drive its schedule stores with an address past their depth, a write included. No store holds a defined word before reset, so nothing is lost, but the top-level bench turns its bound checkers on only from the third edge, and the RAM address checks, which have no reset, see nothing of that cycle.
- `top_missing_first_gnb` finds a channel buffer that reads -128 after power-up only where its random initial state puts one there, which was the case on about three of four seeds tried with the clamp taken out, its own seed among them.
- A RAW code at N <= 64 whose root is a node cannot be decoded. RAW is refused at the top level, and the engine bench's `a_no_root_node` flags such a schedule, but the engine does not refuse it at its input.
- In RAW mode (engine tests only) the payload output carries the first 192 information bits, so a RAW test with more information bits compares those only.
- Testbench lint leaves Verilator's style warnings off (declaration initializers, blocking assignments in clocked bench processes, several checkers in one file, unread fields of watched buses). The RTL is linted with them on.
- `.ci/run` has not been run on eight idle cores on the present code, where the aim is 20 minutes. On two cores (`taskset -c 6,7`) it took 50.2 minutes with the machine's other cores busy, within the aim of 75 and the limit of 100. The compilation of the coverage-instrumented benches is most of the test step.
