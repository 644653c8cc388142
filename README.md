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
 slot_time, symbol_strobe ──► fsl_sched, fsl_regs, fsl_enc

 fsl_dma ──► encode descriptors, payloads ──► fsl_enc ──► m_axis_enc
   ▲          (queue, start gating, front end,   │
   └── records (merged in fsl_sched) ◄─────────── back end)
```

The interface (ports, registers, descriptors, records, rings, timing and the
latency formula) is specified in `doc/interface.rst`, the microarchitecture and
the exact decoding arithmetic in `doc/architecture.rst`, and the design review
with its covering tests in `doc/design_review.rst`. The register header for
software is `sw/fsl_regs.h`.

## Features

Built and tested in both builds (UE: two engines, N up to 512, downlink; gNB:
one engine, N up to 1,024, uplink):

- Decoder engine (`rtl/dec`): 64 min-sum PEs per path for all list paths in
  lockstep, 8-bit saturating LLRs, per-path LLR banks with large stages in
  single-port RAM, lazy copy through pointer tables, rate-0, repetition,
  rate-1 and single-parity-check nodes of up to 64 leaves, a two-stage
  pipelined 2L-to-L selector, 12-bit saturating metrics normalized to a
  minimum of zero, CRC and parity-check bit handling with a CRC table read in
  leaf order and a lazy store of decided bits, an RNTI list of up to four
  entries matched at read-out, and an LFSR recheck. A path that fails an
  unmasked CRC bit keeps its slot, is marked failed and is left out of the
  final choice rather than refilled, so that the CRC keeps its protection
  against false alarms: at L = 8 the list spends log2 L = 3 CRC bits, which
  leaves 21 bits for detection with DCI (CRC24 with 16 RNTI-masked bits, one
  listed RNTI, 19 with four) and BCH, 8 with UCI CRC11 and 3 with UCI CRC6
  (interface specification, CRC bits and the result). List sizes 2, 4 and 8, N
  from 8 to `DEC_N_MAX`. Every decode ends on exactly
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
| `dv/model/` | reference model and its tests |
| `dv/tb/`, `dv/sva/` | testbenches and bound SystemVerilog checkers |
| `dv/tests/cases/` | generated test vectors (`dec_*` engine cases, `top_*` top-level cases) and the points of the frame error rate runs (`fer_points.txt`) |
| `dv/formal/` | SymbiYosys proofs |
| `doc/` | specification and design review |
| `syn/` | elaboration, synthesis and timing scripts, the SDC and the layout configuration |
| `scripts/` | vector generators, table generators, FER and mutation scripts |

## Build and test

The tools are Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys,
Icarus Verilog 13 (for `make gates` only), and Python 3.11 with the packages
in `dv/model/requirements.txt` (`pip install -r dv/model/requirements.txt`).

The test command is:

```
make ci
```

It runs six steps in order: lint, test, elab, coverage, formal and mutants.
The lint and elaboration steps run their targets `JOBS` at a time with one PASS
or FAIL line per file list top line and per bench. The test step runs the test
targets one after another, so one failure does not hide the rest. The coverage
step merges the coverage data that the test runs wrote (see Coverage below).
The formal step runs `make formal-ci`, `JOBS` proofs at a time, and the mutants step `make mutants`, whose
rows build their own benches without coverage (`COVERAGE=0`). `make ci` prints
the wall time and CPU seconds of each step and of each test target, with the
job count and the load average, and ends with a `N passed, N failed` line over
the six steps. `bash .ci/run` installs the Python packages of
`dv/model/requirements.txt` into `build/ci/venv` and then runs `make ci`.

The test targets use every core (`JOBS`, which defaults to the count from
`nproc`). Each bench is built once per configuration. The benches that a target
needs are verilated at the same time, and their C++ is compiled by one make
with `JOBS` jobs, at `-O1` (`BENCH_CXX_OPT`), which takes about half the
compile time of Verilator's default `-Os` and simulates as fast. The cases and
seeds then run `JOBS` at a time, each with its own log. `test-top` builds one
bench per build and counter width, as named by the `build` and `cycle_w` lines
of each case's `cfg.txt` (and, for a case of a reduced build, one per engine
count, `n_max` and `list_size`), and reports the cases listed in
`dv/tests/known_failures.txt` (one line and reason each) without failing.
Every top-level case stops at its own cycle limit, the model's last event in
each phase plus an eighth and 10,000 cycles (see `dv/testplan_top.rst`), so a
case that waits for a record that never comes fails within a few tens of
thousands of cycles.
`test-dec` splits the cases of each engine build into chunks of about equal
decode cycles that run back to back, and the first chunk of each build also
runs the reset tests. `make mutants` runs every killed row of
`dv/mutants.tsv` against the single case or seed that kills it. The rows that
name one make target share one copy of the tree, in which each row's fault
sits behind a switch that the copy reads from a file at time zero, so each
bench is built once for all of its rows, at the tests' own `-O1`. The copy
must first pass each row's test with every fault off; a row whose test fails
then is reported, never counted as killed. A row whose line cannot be put
behind a switch (one inside a function that a parameter calls) gets a copy
of its own. `JOBS` make targets run at a time. The target fails on a killed
row that survives and on any row that is neither killed, proved equivalent
nor waived.

### Coverage

Every simulation bench is built with Verilator's line coverage and its
cover-property counts (`--coverage-line --coverage-user`), and
`dv/coverage.vlt` leaves the testbenches and checkers out of line coverage.
Each run of `make test` writes its own data file next to its log, so the
coverage figures come from the test runs themselves and nothing is simulated
twice. `make coverage` only merges the files with
`verilator_coverage --write` into `build/coverage/merged.dat` and reports
from the merged file (`scripts/coverage.py`, with the report written to
`build/coverage/report.txt`):

- per RTL file, its lines (each source line that a line or branch point
  spans, hit when a point on it was hit) and its branches (each arm of an
  `if`, a `case` and a conditional operator that Verilator counts, merged over
  instances, parameter sets and benches);
- per build, the sums of those counts over the files of `rtl/fsl_ue.f` and of
  `rtl/fsl_gnb.f`. The unit, engine and top-level benches of both builds all
  feed one merged file, so a point counts as hit for a build when any bench
  hit it, and a file that both builds list has the same figure in each;
- the count of every cover property in `dv/sva`, found by its file and line.

The target fails when either build is below 90% of its lines or of its
branches, when a cover property is never hit or is missing from the data,
when the data file of an expected run is missing (a run that did not end, or
a test target that was not run), when a line of the merged file does not
parse, and when an exclusion has no reason or matches no point. Exclusions
are listed in `dv/coverage_waivers.txt`, one a line with the file, the line
range and the reason. Verilator gives no line point to a continuous assignment
without a conditional operator, so those are outside both figures. `COVERAGE=0`
builds the benches without instrumentation, and `make coverage` then fails
on the missing data.

The instrumentation was timed on benches built with and without it, on a
machine shared with other builds (load average 23 to 32 on eight cores), in
CPU seconds. The engine bench (`v512_l8_u0`) took 3.75 s instead of 2.07 s for
its 30 cases back to back, and 2.18 s instead of 1.44 s for a chunk of eight
cases with the reset tests. The construction bench (`n512`) took 57 s instead
of 38 s to build and 1.59 s instead of 1.36 s to run its cases. Most of the
test step is bench compilation, so the build cost dominates. `test-dec`
took 1,405 CPU seconds (1,753 s wall) with `JOBS` = 3 on that machine.

The first full measurement (every test target, then `make coverage`) gave
each build 4,112 of 4,140 lines (99.3%) and 1,940 of 1,960 branches (99.0%)
after the exclusions. Both file lists name the same 61 files, so the two
figures are equal. Files below 100% are `fsl_sched_parse.v` (lines 74 to 89,
the body of a constant function), `fsl_regs_ring.v` (84.8% of lines, 76.7%
of branches), `fsl_regs.v`, `fsl_dec_seq.v` (the branch for a schedule that
starts with `END`, which no legal construction writes), `fsl_sched_latency.v`
and one arm in `fsl_pe.v`. In the six-core CI run below, each build (62 files)
had 4,255 of 4,272 lines (99.6%) and 2,002 of 2,018 branches (99.2%). Every
cover point was hit except `c_irq_by_timer` (hit since by `top_irq_timer`)
and `c_payload_read_decode_queue_full`, which is listed with its
reason in `dv/tests/known_failures.txt` (lines that start with `cover`).
`make coverage` reports a listed cover point without failing, as
`make test-top` does for a listed case (see Known issues).

Two clean clones ran `bash .ci/run`, each with an empty home directory, on
the shared machine while layout runs and other builds used its other cores:
one restricted to six cores (`taskset -c 2-7`, so `JOBS` = 6) and one to two
(`taskset -c 0,1`, `JOBS` = 2). Neither is the final commit. The two-core run
was of a commit on which 17 top-level cases failed on a checker that did not
yet count the reservations of refused jobs, and two scheduler proofs did not
elaborate, so its `test-top` and formal times are somewhat short. The
six-core run was of the commit after those fixes, on which every step passed
except coverage, because no case then raised the interrupt on its time-out
alone; the case `top_irq_timer` was added after it and hits that cover point
(checked on the run's own coverage bench, not in a new CI run). The steps, as
`make ci` printed them:

| step | six cores, wall (s) | six cores, CPU (s) | two cores, wall (s) | two cores, CPU (s) |
|---|---|---|---|---|
| lint | 78 | 177 | 148 | 248 |
| test | 996 | 3,580 | 2,543 | 4,739 |
| of which `test-top` (68 cases, four benches) | 461 | 1,966 | 1,262 | 2,437 |
| of which `test-dec` | 255 | 982 | 712 | 1,350 |
| elab | 306 | 921 | 507 | 820 |
| coverage | 2 | 2 | 2 | 2 |
| formal | 254 | 947 | 325 | 597 |
| mutants | 326 | 1,409 | 809 | 1,456 |
| `.ci/run` in all | 1,986 (33.1 minutes) | | 4,368 (72.8 minutes) | |

The six-core run misses the aim of 30 minutes on eight cores by about three
minutes, and the two-core run meets the limit of 100 minutes. The test step
is most of both, and most of the test step is the compilation of the
instrumented benches.

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on every file list with a `// top:` line, and Verilator's lint warnings (style off) on every testbench and bound checker with the file set and parameters of each bench build; waivers are in `rtl/lint_waivers.vlt` and `dv/lint_waivers.vlt`, each with its reason |
| `make test` | model tests (`test-model`, `test-scl`), unit benches (`test-common`, `test-construct`, `test-path`, `test-ratercv`, `test-enc-front`, `test-enc`), the engine bench on every `dec_*` case (`test-dec`) and the top-level bench on every `top_*` case (`test-top`), all with assertions on and fixed seeds |
| `make coverage` | merges the coverage data of the last `make test` run and reports line and branch coverage of the RTL per file and per build and the cover properties of `dv/sva`; fails below 90% of either build's lines or branches, on a cover property never hit that `dv/tests/known_failures.txt` does not list, and on missing data (see Coverage) |
| `make elab` | Yosys elaboration of every build: fails on a latch, a combinational loop, or an undriven or multiply driven net |
| `make cases`, `make top-cases` | regenerate the committed vectors from the model (`make top-random-cases` writes only the seeded random top-level cases `top_random_*`) |
| `make sweep` | sweep every legal configuration through the model's schedule (schedule length, T_core, T_out) |
| `make test-dec-frames` | the engine against the model on 2,000 frames of the frame error rate configurations at their operating points (outside CI) |
| `make test-dec-random` | the engine against the model on 2,000 frames of random configurations, modes and list sizes near the waterfall (outside CI) |
| `make fer` | checks the frame-batched decoders against the models (`dv/model/tests/test_batch.py`), then runs the fixed-point model against the floating-point references at 20,000 frames a point on four processes (outside CI, about 40 minutes on the shared machine) |
| `make mutants` | re-runs every killed row of `dv/mutants.tsv` (deliberate one-line test bugs, each planted only in a copy of the tree, never in the product) against the test named in its row, the rows of one test sharing a copy with each fault behind a switch, and fails if one now survives or if a copy fails its tests with every fault off |
| `make formal-ci` | the formal step of `make ci`: every unbounded SymbiYosys proof, the bounded ring, completion-side and scheduler checks at the depths in the Formal runs table, and the covers that show those depths reached, `JOBS` runs at a time, one line per run with its result, depth and times |
| `make formal` | the runs of `make formal-ci` and the deeper runs outside CI: the k-induction and pdr runs of the ring, completion-side and scheduler harnesses, the decision contract's own runs, the deeper bounded runs and the longer covers |
| `make synth` | synthesis and static timing on ASAP7 (outside CI); `make synth-<unit>` runs one unit's list of runs, for example `make synth-pe` for `fsl_pe` alone |
| `make synth-gates` | the netlist of the reduced UE build that `make gates` checks, from the synthesis flow of `make synth` (outside CI) |
| `make gates` | gate-level checks of that netlist (outside CI): `gates-top` runs the top-level case `top_gates_loopback` on it in Verilator, and `gates-x` starts it from X in Icarus and checks every control output after reset (see Gate level) |
| `make pnr` | layout of the unit runs in `PNR_RUNS` with the OpenROAD flow on ASAP7, one run after another (outside CI, hours); `make pnr-report` makes the table again from the runs already made (see Place and route) |

## Reference model

The model is written from the specification. It is checked bit for bit against
py3gpp 0.6.0 wherever py3gpp applies: the reliability sequence and input
interleaver (taken from py3gpp), CRC6, CRC11 and CRC24C with the RNTI mask, the
sub-block interleaver, repetition rate matching and recovery, the Gold
sequence, and polar encoding where N = 2^n_max without pre-freezing. py3gpp
0.6.0 has no parity-check bits, puncturing, shortening, coded-bit
interleaving or list decoder, and it fixes N at 2^n_max, so the choice of N,
pre-freezing, parity-check bits, the 24 leading ones of the DCI CRC,
puncturing and shortening in bit selection, coded-bit interleaving, the
fixed-point rate recovery and the list decoder follow 38.212 directly.

The floating-point reference for the FER target is the project's own CA-SCL
decoder (`dv/model/fslmodel/floatscl.py`) at L = 8. It decides bit by bit on
floating-point LLRs with LLR-based path metrics, merges no nodes, prunes on no
CRC bit and at the end takes the smallest-metric path whose CRC holds (and,
for DCI, whose RNTI is listed). It runs with the exact f
(2 atanh(tanh(a/2) tanh(b/2)) in log-sum form, with the exact metric penalty
ln(1 + exp(-(1 - 2u)L))) or with min-sum f and the penalty |L| for a decision
against the sign. The target is judged against the exact form, the usual
floating-point form of the list decoder, and the min-sum form shows how much
of the gap is quantization alone. py3gpp 0.6.0 has no list decoder. Its
`nrPolarDecode` takes a list size but ignores it and runs min-sum SC decoding
at N = 2^nmax (512 or 1,024) without CRC, parity-check bits or the
pre-freezing of puncturing and shortening. `dv/model/tests/test_batch.py` runs
it against the project's decoder at L = 1 with min-sum f on 40 frames each of
the DCI and UCI configurations below at their operating points, and every
decided bit of c is equal, including the frames that SC decodes wrongly. At
L = 1 with min-sum f the project's decoder is py3gpp's decoder, and at L = 8
it adds the CRC-aided list, which is why it stands in for the list decoder
that the target names. The nearest served package with a 5G list decoder,
sionna, installs here but pulls several gigabytes of machine-learning wheels,
and its 5G encoder has no parity-check bits, no 24 leading ones and no RNTI
mask, so it cannot serve as the reference for these codes.

`make fer` runs the frame-batched forms of the three decoders and of the link
(`dv/model/fslmodel/batch.py`), vectorized over frames and paths.
`test_batch.py` first checks them against the scalar models on every
configuration: the fixed-point form bit for bit (status, payload, metric,
RNTI index and winning slot) on 300 frames at the operating point, 1.5 dB
below it and of pure noise, the floating-point forms in their decisions on 60
frames, and the link's coded bits and channel buffers against the scalar
encoder and rate recovery. The scalar model stays the reference of every
engine test.

## Measured results

| figure | value | target | measured by |
|---|---|---|---|
| UE blind search, 48 candidates at N = 512 with shared CCEs and PDCCH scrambling, first start tick to last completion | 28,046 cycles | 72,000 | `make test-top` (cases `top_blind_search_48` and `top_enc_stall_blind_search`, the second with `m_axis_enc` held throughout) |
| gNB back-to-back UCI decodes, 20 at N = 1024 with K up to 200, longest interval between consecutive completions with the record channel unstalled | 1,676 cycles | 3,000 | `make test-top` (case `top_gnb_back_to_back`) |
| predicted minus observed completion, every decode of every top-level case in both builds | 0 cycles | 0 | `make test-top` |
| jobs on schedule behind a job whose descriptor memory answered late: gNB strobes 100 cycles apart with job 0's read 11 cycles later, UE search of 48 with descriptor 3's read 20 and 100 cycles later | same outcome and `OBSERVED` as with every descriptor on time, with 1, 1 and 4 jobs `LATE` | same, at most ceil(x / 28) - 1 jobs late behind one x cycles late (interface specification, Late jobs) | `make test-top` (cases `top_late_reserve_gnb_pair_*` and `top_late_drain_48_ue_*`) |
| engine done cycle, payload, status and metric against the model, every `dec_*` case in five builds | exact | exact | `make test-dec` |
| engine against the model on 2,000 frames of the three frame error rate configurations at their operating points (DCI -3.0 dB, UCI -4.75 dB, short UCI -1.5 dB, seed 1): 1,985 found with the sent payload, 1 found with a wrong payload, 2 not found with a path that passed its CRC bits but matched no RNTI, 12 not found with every path failed, and the bench's four reset tests | 2,004 of 2,004 equal | equal | `make test-dec-frames` |
| engine against the model on 2,000 random frames (seed 1), after the last engine change (the merge of the single decode start cycle with the per-bank stage RAM controls) | 2,012 of 2,012 jobs equal | equal | `make test-dec-random` (then named `make test-dec-frames`) |
| encoder streams against the model at the top level: DCI at every aggregation level, BCH, UCI with CRC6, PC bits and CRC11 across repetition, puncturing and shortening, loopback through the decoder | exact | exact | `make test-top` (`top_enc_*`, and `top_gnb_enc_*` in the gNB build) |
| encoder interval, first beats of DCI jobs k and k + 2 over 32 back-to-back jobs of a run of 36 on one tick (A = 40, E = 216, N = 256), every pair checked | 9 cycles at most, 8.97 on average | 2I = max(2W, W + 5, 2B, 2R) = 9 (interface specification, Encode timing) | `make test-top` (case `top_enc_rate_32`) |
| encoder interval as above over 36 jobs of a run of 40 at N = 64 (A = 12, E = 60), where the read data channel's 2R is the largest term | 8 cycles at most, 6.97 on average | 2I = 8 | `make test-top` (case `top_enc_rate_n64`) |
| encoder interval in back-to-back runs of one configuration with descriptors queued, unit bench | 20 of 20 pairs equal to the encoder's own pace max(2W, W + 5, 2B) | equal | `make test-enc` (`tb_enc`) |
| encoder start offset of a job waiting for its tick at an idle encoder | 2 cycles | | `make test-enc` (`tb_enc`) |
| decode time T_core + T_out, DCI A = 136 (K = 160), N = 512 | 1,354 cycles | | `make sweep` |
| longest schedule over every legal configuration | 370 words (store 384) | | `make test-construct` |
| fixed-point L = 8 against the floating-point CA-SCL decoder at L = 8 with exact f, Es/N0 gap at FER 1e-2 (DCI, UCI, short UCI; see Frame error rate) | 0.015, 0.095, 0.003 dB | 0.25 dB | `make fer` (seed 1) |
| the same against min-sum f | -0.003, 0.051, 0.002 dB | 0.25 dB | `make fer` (seed 1) |

Frame error rate. `make fer` (seed 1, `FER_SEED`) runs 20,000 frames at every
point of `dv/tests/cases/fer_points.txt` through the fixed-point model at
L = 8 and the floating-point CA-SCL decoder at L = 8 with exact f and with
min-sum f, on QPSK over AWGN. Es/N0 is per QPSK symbol. The fixed-point model
sees the 6-bit demapper output (nominal +-1 scaled to +-8) after the engine's
rate recovery, and the floating-point decoders see exact LLRs. A frame is in
error unless it is found with the sent payload and RNTI. The crossing of
FER 1e-2 is interpolated in log10(FER) between the two measured points on
either side of it, 0.25 dB apart. The run fails when the operating point of a
configuration in the points file, where `make test-dec-frames` draws its
frames, is not the point nearest FER 1e-2 of the fixed-point model. Two runs
gave the same counts. The second, with the operating point check, took 2,269 s
on four processes after the batched decoders' tests, while the machine's load
average was about 22 on eight cores.

| configuration | code | engine build |
|---|---|---|
| DCI | A = 136, CRC24 with RNTI mask (K = 160), E = 864 (aggregation level 8), N = 512, repetition, PDCCH scrambling | UE, N = 512 |
| UCI | A = 189, CRC11 (K = 200), E = 1,500, N = 1,024, repetition, coded-bit interleaver, no PC bits at this K | gNB, N = 1,024 |
| short UCI | A = 12, CRC6 and three PC bits (K = 18), E = 70, N = 64, repetition, coded-bit interleaver | gNB, N = 1,024 |

| configuration | Es/N0 (dB) | frames | errors fixed | errors exact f | errors min-sum f | FER fixed | FER exact f | FER min-sum f |
|---|---|---|---|---|---|---|---|---|
| DCI | -3.50 | 20,000 | 1,252 | 1,118 | 1,233 | 6.26e-2 | 5.59e-2 | 6.17e-2 |
| DCI | -3.25 | 20,000 | 568 | 484 | 554 | 2.84e-2 | 2.42e-2 | 2.77e-2 |
| DCI | -3.00 | 20,000 | 215 | 203 | 218 | 1.07e-2 | 1.01e-2 | 1.09e-2 |
| DCI | -2.75 | 20,000 | 81 | 68 | 79 | 4.05e-3 | 3.40e-3 | 3.95e-3 |
| DCI | -2.50 | 20,000 | 18 | 17 | 18 | 9.00e-4 | 8.50e-4 | 9.00e-4 |
| UCI | -5.25 | 20,000 | 1,413 | 976 | 1,135 | 7.07e-2 | 4.88e-2 | 5.68e-2 |
| UCI | -5.00 | 20,000 | 560 | 381 | 448 | 2.80e-2 | 1.91e-2 | 2.24e-2 |
| UCI | -4.75 | 20,000 | 196 | 130 | 159 | 9.80e-3 | 6.50e-3 | 7.95e-3 |
| UCI | -4.50 | 20,000 | 54 | 30 | 37 | 2.70e-3 | 1.50e-3 | 1.85e-3 |
| UCI | -4.25 | 20,000 | 16 | 4 | 8 | 8.00e-4 | 2.00e-4 | 4.00e-4 |
| short UCI | -2.00 | 20,000 | 522 | 506 | 503 | 2.61e-2 | 2.53e-2 | 2.51e-2 |
| short UCI | -1.75 | 20,000 | 377 | 370 | 372 | 1.88e-2 | 1.85e-2 | 1.86e-2 |
| short UCI | -1.50 | 20,000 | 220 | 219 | 218 | 1.10e-2 | 1.09e-2 | 1.09e-2 |
| short UCI | -1.25 | 20,000 | 123 | 121 | 125 | 6.15e-3 | 6.05e-3 | 6.25e-3 |
| short UCI | -1.00 | 20,000 | 94 | 93 | 96 | 4.70e-3 | 4.65e-3 | 4.80e-3 |
| short UCI | -0.75 | 20,000 | 45 | 49 | 45 | 2.25e-3 | 2.45e-3 | 2.25e-3 |
| short UCI | -0.50 | 20,000 | 35 | 31 | 32 | 1.75e-3 | 1.55e-3 | 1.60e-3 |

| configuration | FER 1e-2 at, fixed | exact f | min-sum f | gap against exact f | gap against min-sum f | target | measured by |
|---|---|---|---|---|---|---|---|
| DCI | -2.981 dB | -2.997 dB | -2.979 dB | 0.015 dB | -0.003 dB | 0.25 dB | `make fer` (seed 1) |
| UCI | -4.755 dB | -4.850 dB | -4.805 dB | 0.095 dB | 0.051 dB | 0.25 dB | `make fer` (seed 1) |
| short UCI | -1.459 dB | -1.462 dB | -1.461 dB | 0.003 dB | 0.002 dB | 0.25 dB | `make fer` (seed 1) |

Every configuration meets the target against both forms. With about 200
errors at the points next to each crossing, one standard deviation of the
FER there is about 7 %, which moves a crossing by 0.02 to 0.03 dB, so the
small negative gap of DCI against min-sum f is within the noise of the run.
The short code's curve falls more slowly than the others, for all three
decoders alike.

Formal runs. `make formal-ci` is the last step of `make ci`. It runs every
unbounded proof and the covers that fit the CI budget, `JOBS` runs at a time,
and `make formal` adds the deeper runs. Each run prints one line with its
result, mode, engine, depth or deepest cover step, and its wall and CPU
seconds (user plus system of SymbiYosys and its solvers), and the target
fails on any run that does not end in PASS or whose status cannot be read. A
bound of D checks steps 0 to D - 1. The CI rows below are from one
`make formal-ci` run with `JOBS` = 3 (a prove task with two engines runs them
side by side) on the shared machine at a load average of 7 to 15 on its
eight cores, so the wall times are longer than on an idle machine. All 21
runs passed, and the target took 763 s wall and 1,151 CPU seconds in all.
The rows marked outside CI are from single runs on the same machine, some
of them stopped by hand.

| run | what it shows | result | mode, engine and depth | wall (s) | CPU (s) |
|---|---|---|---|---|---|
| `fsl_path-l2` | the selector keeps the L smallest metrics, L = 2 | PASS | k-induction, smtbmc bitwuzla: unbounded, base case to depth 6, induction from step 2 | 13 | 8 |
| `fsl_path-l4` | the same at L = 4 | PASS | k-induction, smtbmc bitwuzla: unbounded, base case to depth 6, induction from step 2 | 137 | 78 |
| `fsl_path-cover_l2` | covers of the selector at L = 2 | PASS | cover, smtbmc bitwuzla: 4 covers reached, deepest at step 7 (bound 12) | 6 | 4 |
| `fsl_path-cover_l4` | covers of the selector at L = 4 | PASS | cover, smtbmc bitwuzla: 4 covers reached, deepest at step 10 (bound 12) | 22 | 14 |
| `fsl_lazy-l2` | no path reads a lazy-copy slot that another path has overwritten, N = 32, L = 2 | PASS | k-induction, smtbmc yices: unbounded, base case to depth 10, induction from step 6 | 81 | 69 |
| `fsl_lazy-l4` | the same at L = 4 | PASS | k-induction, smtbmc yices: unbounded, base case to depth 10, induction from step 6 | 279 | 130 |
| `fsl_lazy-cover_l2` | covers of the lazy copy at L = 2 | PASS | cover, smtbmc yices: 2 covers reached, deepest at step 19 (bound 24) | 204 | 100 |
| `fsl_dec_seq-prove` | the engine sequencer finishes exactly T_core + T_out after its decode start, N = 8 to 32 | PASS | k-induction, smtbmc yices: unbounded, base case to depth 8, induction from step 6 | 38 | 23 |
| `fsl_dec_seq-prove_all_n` | the same at N = 8 to 1,024 | PASS | k-induction, smtbmc yices: unbounded, base case to depth 8, induction from step 6 | 56 | 29 |
| `fsl_dec_seq-cover` | covers of the sequencer | PASS | cover, smtbmc yices: 3 covers reached, deepest at step 41 (bound 60) | 48 | 21 |
| `fsl_ring_room-prove` | completion-slot accounting of `fsl_regs` with every firmware write allowed | PASS | k-induction, smtbmc yices: unbounded, base case to depth 6, induction from step 3 | 161 | 57 |
| `fsl_ring_room-cover` | a ring filled by written and reserved records, a resize of the idle ring | PASS | cover, btor btormc: 2 covers reached, deepest at step 8 (bound 20) | 5 | 2 |
| `fsl_ring-bmc` | the ring path and the fetch contract, encode ring idle: two decode descriptors | PASS | bmc, abc bmc3: bounded to depth 17, steps 0 to 16 | 98 | 39 |
| `fsl_ring-cover_fetch` | the second decode descriptor delivered | PASS | cover, btor btormc: 1 covers reached, deepest at step 16 (bound 24) | 43 | 15 |
| `fsl_ring_enc-bmc` | the same with both submission rings and the encoder stand-in: two descriptors of each ring | PASS | bmc, abc bmc3: bounded to depth 17, steps 0 to 16 | 204 | 105 |
| `fsl_ring_enc-cover_fetch` | the second decode and the second encode descriptor delivered | PASS | cover, btor btormc: 2 covers reached, deepest at step 16 (bound 24) | 59 | 28 |
| `fsl_ring_cpl-bmc` | the completion side under the fetch contract: two records written | PASS | bmc, abc bmc3: bounded to depth 16, steps 0 to 15 | 46 | 26 |
| `fsl_ring_cpl-cover` | covers of the completion side (second record written at step 15) | PASS | cover, btor btormc: 5 covers reached, deepest at step 20 (bound 24) | 136 | 75 |
| `fsl_sched-bmc.d12` | the whole scheduler: record checks and the decision's contract, bounded | PASS | bmc, smtbmc yices: bounded to depth 12, steps 0 to 11 | 192 | 103 |
| `fsl_sched_issue-prove` | load-start queue and trackers under the decision's contract: the tracked job's record on its committed cycle, once, in engine order | PASS | k-induction and pdr side by side, smtbmc bitwuzla + abc pdr: unbounded, induction from step 1 | 40 | 80 |
| `fsl_sched_issue-cover` | one and two records of each engine under the contract | PASS | cover, btor btormc: 3 covers reached, deepest at step 20 (bound 24) | 77 | 64 |
| `fsl_sched_issue-prove_four` (outside CI) | the launch-and-tracker properties at a load-start queue of four entries | not finished: stopped in its induction after 555 s, with bitwuzla alone | k-induction, smtbmc bitwuzla, depth 3 | over 555 | |
| `fsl_sched-contract` (outside CI) | the decision's contract with four jobs since reset and no record path, bounded | not finished: steps 0 to 16 passed in 235 s, stopped in step 17 after about 750 s | bmc, abc bmc3, depth 24 | over 750 | |
| `fsl_sched-contract_cover` (outside CI) | two commits to each engine | FAIL: not reached within the bound | cover, btor btormc, bound 24 | 406 | |
| `fsl_sched-prove`, `-cover`, `-cover_two` (outside CI) | the whole scheduler, unbounded, and its record covers | not run on the committed harness; on the 64-entry queue the induction failed on unreachable states and the covers did not finish (see Known issues) | k-induction and pdr side by side; smtbmc yices covers | | |
| `fsl_ring_cpl-prove` (outside CI) | the completion side, unbounded | not finished: yices alone stopped in its first induction step after 1,420 s, bitwuzla alone after 570 s | k-induction and pdr side by side, depth 3 | over 1,420 | |
| `fsl_ring_cpl-cover_enc` (outside CI) | two decode and two encode records written, and the encode covers | not finished: bound 15 reached after about 1,000 s | cover, btor btormc, bound 28 | over 1,000 | |
| `fsl_ring-prove`, `fsl_ring_enc-prove`, `-cover`, `fsl_ring_cpl-prove_enc`, `-bmc_enc`, `fsl_sched_issue-bmc` (outside CI) | the remaining ring and launch-and-tracker runs | not run on the committed harnesses | | | |

The ring is checked in two harnesses that meet at the descriptor fetch.
`dv/formal/fsl_ring_formal.sv` keeps `fsl_regs`, the whole of `fsl_dma` and
the scheduler's record merge, with the job layer replaced by a stand-in that
gives each popped job one record. It checks that descriptors of each ring
leave in ring order from the consumer index, never one whose read failed,
that at most eight reads are outstanding, that records reach memory in
production order at consecutive slots, and the fetch unit's contract with
the completion side: a read reserves a completion slot only when the credits
allow, for one ring at a time and never on two cycles in a row, and each read
in flight retires once, as a delivered descriptor or as a discard.
`dv/formal/fsl_ring_cpl_formal.sv` keeps `fsl_regs`, the record merge and
`fsl_dma_record`, takes that contract as its assumption in place of the
fetch unit, and checks the completion side: records written in production
order, each once, at consecutive slots from the producer index, never over a
record that firmware has not consumed, the result credit of each write
response returned to its record's ring, CPL_BUSY while a read or a record
is open, and the encode order rule. Both harnesses cut the result queue from
128 to 16 entries (the smallest depth built as RAM and output buffer like the
shipped queue, through `fsl_dma`'s `RESULT_DEPTH`), the rings to four entries
(two for the encode ring), and tie record fields other than tag, kind,
engine, status and the encode job number to zero. Every firmware write to
the ring registers is allowed. The encoder stand-in gives each popped job a
class (refusal, `BUS_ERROR`, `DONE`) and lets a record pass an earlier job's
record only where the specification's order allows. The bounded runs leave
out the induction invariants (`INVARIANTS` = 0) and use the `abc bmc3`
engine, which drops the record bits that no check reads.

The scheduler is checked in two harnesses that meet at the commit of a job.
`dv/formal/fsl_sched_formal.sv` keeps the whole of `fsl_sched` with the
latency unit and the engines replaced by stand-ins, at a job queue and a
load-start queue of 16 entries (`fsl_sched`'s `QUEUE_DEPTH`, the smallest
depth at which the load-start queue keeps its RAM form). Each engine stand-in
takes its job's figures at load start and finishes exactly T_core + T_out
after its decode start, which is what `fsl_dec_seq-prove` proves of the
engine's sequencer. T_core of each of four configuration classes is a free
constant chosen in reset, and T_rr is held to at least 2 cycles (the
specification's is at least 42), because a job's tracker entry is written on
the cycle after its load start. Jobs are UCI descriptors at N = 32 with CRC6,
at most two without a record (`MAX_JOBS`), with symbol strobes on free cycles
carrying the cycle count, and the cycle counter is narrowed to 16 bits
(`CYCLE_W`). The scheduler has no list-size parameter and T_core is free, so
one run serves L = 2 and L = 4. The harness checks that every engine record
carries OBSERVED equal to PREDICTED and to the stand-in's done cycle counted
from the tick, that `TIMING` never rises, that no engine is started while it
decodes, that each record belongs to a job without one (a refusal to a job
never issued, an engine record to a job issued to that engine), that records
per engine leave in issue order and that each job is issued once. It also
asserts the decision's contract on every commit: a load start at least one
cycle out and after the previous commit's, rate recovery for at least two
cycles, decode for exactly the stand-in's time, and, while the engine's
previous job has no record, a load only after that job's decode start and a
decode only after its done cycle.

`dv/formal/fsl_sched_issue_formal.sv` keeps the load-start queue and both
engine trackers with the same engine stand-ins and takes commits under that
contract as its assumption. It follows one tracked job, chosen freely at its
commit: the job's record comes on its committed done cycle with OBSERVED
equal to PREDICTED and to that cycle from its tick, it comes once and from
its engine, and no record of a later job on that engine comes first. As the
choice is free, this holds for every job. The k-induction closes with
invariants on the queue entries, the push register, each tracker's decoding
and loaded job and the tracked job's place, which bound the load starts
since each tracker entry's own by the cycles that entry has left. It runs with an 8-bit cycle counter
(stamps within a window of 32 cycles, engine times below 32 cycles) and a
load-start queue of two entries, which matches the whole-scheduler harness's
two jobs without a record but is built as registers rather than in the
shipped RAM form, so the RAM form of the load-start queue is covered only by
`fsl_sched-bmc.d12` and the unit and top-level tests. The proof at a queue
of four entries (`fsl_sched_issue-prove_four`) is in `make formal` and has
not finished.

What each bounded depth covers, from the covers of the same harness: the
second decode descriptor leaves the fetch unit at step 16 at the earliest
(`c_two_delivered`), and in the encode harness the second decode descriptor
at step 13 and the second encode descriptor at step 16, so `fsl_ring-bmc`
and `fsl_ring_enc-bmc` at depth 17 check the fetch-side properties on two
descriptors of each ring and the record order on at most one record. In the
completion harness the second record's first beat is written at step 15
(`c_refusal_and_engine`) and its write response comes at step 19
(`c_record_written`), so `fsl_ring_cpl-bmc` at depth 16 checks the order,
slot and room of the first two records. In the encode completion harness no
trace writes two decode and two encode records by step 15, where its cover
stood after about 1,000 s. `fsl_sched-bmc.d12` covers the intake, queueing
and figures of up to two jobs and the first decision (step 8 at the
earliest), so it checks the decision's contract on the first commit at most
and no engine record.
`fsl_sched_issue-cover` shows a cancelled record at step 11, one record of
each engine at step 13 and two of each at step 20 under the contract, and
`fsl_sched_issue-prove` covers every step by k-induction. After the
reservation of jobs refused `LATE` was merged, the launch harness ties the
load-start queue's reservation input low and asserts that no queued entry
carries the reservation mark (`a_reserve`), without which the induction
failed. Its row gives that run alone, and the covers were run again on the
merged RTL (3 reached, deepest at step 20, 79 s).

Each property has a concurrent twin in `dv/sva/`, run in every top-level
case: `fsl_top_ring_chk`, `fsl_dma_fetch_chk`, `fsl_dma_record_state_chk` and
`fsl_regs_slots_chk` for the ring, `fsl_top_completion_chk` for OBSERVED and
PREDICTED, and `fsl_sched_order_chk` for the per-engine issue order, the
open-job accounting (every record closes an open job, every job is issued
once, and the open decode jobs equal the jobs held in the queue, the
decision, the load-start queue, the trackers and the merge) and the
decision's contract on every commit.

Synthesis and static timing on ASAP7 at the slow corner (RVT), 2,083 ps
clock, before placement and without wires, so these slacks are optimistic.
`make synth` maps the engine with its hierarchy kept and builds each top from
the netlists of its engine, scheduler, rate recovery and construction units,
one part run per parameter set of a module, which sta links and times as one
design. Wall time is yosys plus sta on the shared build machine, given for the
runs made with the current flow. The runs of `fsl_crc`, `fsl_sched`,
`fsl_dma`, the gNB rate recovery and the construction unit at DEC_N_MAX 1024
were made while the machine carried a load average of 15 to 28 on eight
cores, and the `fsl_llr_buf` run at about 7, so their wall times are longer
than on an idle machine:

| unit | cells | flops | macros | worst setup slack (ps) | wall time | measured by |
|---|---|---|---|---|---|---|
| fsl_construct, DEC_N_MAX 512 | 30,733 | 4,308 | 0 | 1,170 | 2 min | `make synth-construct` |
| fsl_construct, DEC_N_MAX 1024 | 38,097 | 5,696 | 0 | 1,188 | 3 min | `make synth-construct` |
| fsl_path, L = 8 | 15,228 | 659 | 0 | 643 | | `make synth-path` |
| fsl_crc, L = 8, downlink (was 153,343 cells before the ordinal-order table) | 59,278 | 6,681 | 3 | 726 | 15 min | `make synth-crc` |
| fsl_crc, L = 8, uplink (was 156,262 cells) | 60,933 | 6,726 | 3 | 576 | 14 min | `make synth-crc` |
| fsl_regs | 4,558 | 438 | 0 | 889 | | `make synth-job` |
| fsl_dma, with the encode ring | 13,406 | 3,015 | 7 | 970 | 1 min | `make synth-job` |
| fsl_llr_buf | 4,352 | 221 | 24 | 794 | under 1 min | `make synth-job` |
| fsl_sched, UE (6,208 flops in the record merge), with the late reservation | 123,908 | 19,028 | 25 | 441 | 12 min | `make synth-job` (as a part of `make synth-top`) |
| fsl_sched, gNB, with the late reservation | 122,351 | 19,225 | 25 | 495 | 12 min | `make synth-job` (as a part of `make synth-top`) |
| fsl_ratercv, UE | 41,835 | 6,125 | 0 | 618 | 3 min | `make synth-job` |
| fsl_ratercv, gNB, with the coded-bit deinterleaver | 29,473 | 2,746 | 34 | 537 | 4 min | `make synth-job` |
| fsl_enc_front | 92,033 | 10,159 | 9 | 776 | | `make synth-enc` |
| fsl_enc_back | 56,744 | 3,695 | 0 | 984 | | `make synth-enc` |

The full-size runs below are of the current RTL. The engines were built as
parts of `make synth-top` (the same runs as `make synth-dec`), two at a time
with the scheduler, rate-recovery and construction parts beside them, while
the machine carried a load average of 15 to 30 on eight cores. Each top was
then linked from those parts and a new scheduler part of the current RTL,
the two tops side by side. The top runs were made before the list-size
field of the build register in `fsl_regs` was given its width, which does
not change its value. Every slack is before placement. The worst path of
each top starts at the `symbol_strobe` port, whose input delay is 400 ps
(`syn/fsl.sdc`), so the worst flop-to-flop path is given too:

| run | cells | flops | macros | worst setup slack (ps) | worst hold slack (ps) | worst path | worst flop-to-flop slack (ps) and path | wall time | measured by |
|---|---|---|---|---|---|---|---|---|---|
| `dec_n512_l8`, fsl_dec, N 512, L = 8, downlink | 725,199 | 85,839 | 35 | 585 | 5.9 | `u_seq` stage register to a bank result register of `u_pe`, 29 cells | the same | 122 min | `make synth-dec` |
| `dec_n1024_l8_up`, fsl_dec, N 1024, L = 8, uplink | 702,720 | 72,242 | 139 | 537 | 5.9 | `u_seq` stage register to a stage LLR register of `u_pe`, 30 cells | the same | 145 min | `make synth-dec` |
| `top_ue1`, fsl_top, two engines at N 512, L = 8, and the encoder | 1,879,664 | 228,940 | 135 | 21 | 43.6 | `symbol_strobe` to a record entry of the scheduler's merge, 34 cells | 116, an unnamed scheduler register through the scheduler's `rr_start` output into `k_reg` of rate recovery, 42 cells | 27 min for the link and sta, after its parts | `make synth-top` |
| `top_gnb1`, fsl_top, one engine at N 1024, L = 8, uplink, and the encoder | 1,094,979 | 123,394 | 238 | 68 | 43.6 | `symbol_strobe` to a record entry of the scheduler's merge, 34 cells | 264, an unnamed scheduler register to `loading_end_reg` of its load-start queue, 38 cells | 24 min for the link and sta, after its parts | `make synth-top` |

### Gate level

`make gates` checks the synthesized netlist of a reduced UE build with one
engine, `DEC_N_MAX` 128 and list size 2. The scheduler, encoder, rate
recovery, DMA, registers and occasion buffer are those of the shipped UE
build. The full UE top is 1.9 million cells (`make synth-top`), too large
to simulate here. N = 128 is the smallest code of a DCI (AL1, E = 108), so no smaller
build can run a decode with its record next to an encode with its stream.
The top-level bench and the model both take the reduced build, and the case
`top_gates_loopback` also runs in `make test-top` on the RTL, which builds a
fourth bench for it.

`make synth-gates` builds the netlist with `syn/synth.tcl` in the way that
`make synth` builds a top. Five parts are mapped flat by their own runs (the
scheduler, the encoder, the engine, rate recovery and the construction unit
of the engine), and a top run maps the rest with the parts as black boxes.
The fakeram macros stay black boxes in the netlist. At simulation they bind
to the project's own models in `dv/gates/fsl_macro_models.v`, which lose the
read word on a cycle without a chip enable, as the macros do. The platform's
`verilog` folder has fakeram models too, but their write ORs the new word
into the old one, and its register-file models have the single-port pins, so
they are not used. The cell models are the platform's own, read where they
lie: the combinational cells in both simulators, the flow's UDP-free flop
models with one added flop (`DFFHQx4`, in `dv/gates/fsl_asap7_dff_models.v`)
in Verilator, and the PDK's UDP flops, which start at X, in Icarus. Both
simulations run at zero delay with the timing checks off.

| netlist part | cells | flops | macros | yosys wall time (s) |
|---|---|---|---|---|
| `fsl_sched`, one engine, `DEC_N_MAX` 128 | 101,602 | 16,217 | 25 | 1,083 |
| `fsl_enc` | 179,912 | 19,714 | 9 | 2,907 |
| `fsl_dec`, N 128, L = 2 | 143,136 | 19,160 | 27 | 3,088 |
| `fsl_ratercv`, one engine, `DEC_N_MAX` 128 | 25,809 | 3,040 | 0 | 551 |
| `fsl_construct`, `DEC_N_MAX` 128 | 25,164 | 3,262 | 0 | 407 |
| `fsl_top` with the parts as black boxes | 22,194 | 3,674 | 31 | 67 |
| whole netlist | 497,817 | 65,067 | 92 | 70 minutes for `make synth-gates` |

The runs went two at a time on the shared machine at a load average of 20 to
28 on eight cores, so the times are longer than on an idle machine. The
macros of this build are `fakeram7_256x32`, `fakeram_64x20`,
`fakeregfile_32x46`, `fakeregfile_64x64` and `fakeregfile_128x64`, so only
those five of the eighteen macro models were simulated.

| check | what was run | result | wall time |
|---|---|---|---|
| `make gates-top` | `tb_top` with `+define+TB_GATES` in Verilator on the netlist, case `top_gates_loopback` (one DCI encode with its stream and record, one decode with its record, expected values from the model) | no result yet (see Known issues) | |
| `make gates-x` | `dv/gates/tb_gates_x.v` in Icarus (`iverilog -g2012`): every input driven, every flop and macro word at X, reset held 16 cycles, then 600 cycles with symbol strobes and one `ID` read; `s_axil` ready and valid, `m_axi` valid and ready, `m_axis_enc_tvalid`, `s_axis_llr_tready` and `irq` must be 0 or 1 on every cycle after reset, and the read must return 0x4653_0100 | pass | 637 s for the compile and both runs |

`gates-x` also runs the harness a second time with `+inject_x`, which drives
`s_axil_arvalid` to X for one cycle after reset, and fails unless that run
reports an unknown output (it reports `s_axil_rvalid` and `s_axil_arready`
unknown in cycle 22). Once, in a copy of the tree that was not committed, the
reset of `read_response_reg` in `fsl_regs` was removed and the top run
synthesized again. `gates-x` then failed with `s_axil_rvalid` and
`s_axil_arready` unknown in cycle 0 after reset.

### Place and route

`make pnr` takes unit builds through the stock OpenROAD flow on ASAP7 at
480 MHz (`FLOW_HOME`), every run from the one configuration `syn/config.mk`,
which picks the unit and its parameters by `FSL_UNIT`, and the one SDC
`syn/fsl.sdc`. The runs named by `PNR_RUNS` go one after another, each with
`PNR_CORES` (3) threads and its own work folder `build/pnr/<run>`. The SDC
gives every port but the clock a minimum and a maximum delay (inputs 20 and
400 ps, outputs -20 and 400 ps) and has no timing exception. Setup and hold
are checked at the slow (WC) and the fast (BC) corner, on the parasitics that
the flow extracts from the routed design.

Clock tree synthesis repairs hold with a budget of as many buffers as the
design has instances (`syn/pnr_cts.tcl`), instead of the resizer's 20 %, which
the flow has no variable for. The budget is needed by units whose input ports
drive macro pins. Such a pin sees the latency of the macros' clock tree and the
port sees none, so with the 20 ps minimum input delay almost the whole
latency has to be made up with hold buffers on every such pin.

After the flow's final report, `syn/pnr_final.tcl` writes the worst setup and
hold slack of each corner with their start and end points, and the number of
signal nets with two or more pins and no wire. `scripts/pnr_report.py` reads
that report, the final metrics, the router's DRC report (checked against the
router log's count) and the run's wall time, and writes one row per run to
`build/pnr/report.md`. It fails on a missing report or figure and on a line it
cannot parse, and `make pnr` fails on any run with an unrouted net, a DRC
violation or a negative slack.

Units up to 40,000 cells are laid out whole. The larger ones are laid out at
reduced sizes or as their sub-units. The cells before placement come from
`make synth` where the synthesis table above has the run, and otherwise from
the same rule with the run given on the command line (for example
`make build/synth/q_crc_l2/summary.txt SYNTH_RUN_q_crc_l2="fsl_dec fsl_crc LIST_SIZE=2 DEC_UPLINK=0"`):

| run | module and parameters | cells before placement | part of the block |
|---|---|---|---|
| `regs` | fsl_regs, ENGINES 2, DEC_N_MAX 512 | 4,558 | whole unit |
| `llr_buf` | fsl_llr_buf, 24 macros | 4,352 | whole unit |
| `sched_queue` | fsl_sched_queue, 18 macros | 908 | job queue of fsl_sched |
| `enc_crc` | fsl_enc_crc | 8,176 | CRC attachment of fsl_enc_front |
| `sched_admit` | fsl_sched_admit, ENGINES 2, ENGINE_W 1, CYCLE_W 32 | 10,838 | admission of fsl_sched |
| `sched_launch` | fsl_sched_launch, ENGINES 2, ENGINE_W 1, CYCLE_W 32, 7 macros | 13,174 | load-start queue and launch of fsl_sched |
| `dma` | fsl_dma, ENCODER 1, 7 macros | 13,406 | whole unit |
| `enc_xform` | fsl_enc_xform | 13,744 | butterfly of fsl_enc_front |
| `path_l8` | fsl_path, LIST_SIZE 8 | 15,228 | whole unit |
| `enc_rows` | fsl_enc_rows, SLOTS 8, SLOT_W 3 | 25,825 | row store of fsl_enc_front |
| `ratercv_n1024` | fsl_ratercv, ENGINES 1, DEC_N_MAX 1024, DEC_UPLINK 1, ENGINE_W 1, CH_AW 6, 34 macros | 29,473 | whole unit, gNB build |
| `construct_n512` | fsl_construct, DEC_N_MAX 512, SCH_DEPTH 384 | 30,733 | whole unit, UE engines |
| `ratercv_n256` | fsl_ratercv, ENGINES 2, DEC_N_MAX 256, ENGINE_W 1, CH_AW 4 | 30,861 | UE build at reduced N |
| `crc_l2` | fsl_crc, LIST_SIZE 2, DEC_UPLINK 0, 3 macros | 33,376 | reduced list size |
| `psum_l8_n64` | fsl_psum, LIST_SIZE 8, DEC_N_MAX 64 | 35,359 | reduced N |
| `sched_latency_n256` | fsl_sched_latency, DEC_N_MAX 256 | 37,394 | latency unit of fsl_sched at reduced N |
| `construct_n1024` | fsl_construct, DEC_N_MAX 1024, SCH_DEPTH 384 | 38,097 | whole unit, gNB engine and encoder |
| `crc_l4` | fsl_crc, LIST_SIZE 4, DEC_UPLINK 0, 3 macros | 39,499 | reduced list size |

The runs below ran to the end. Slacks are in ps, at the end of the flow on
extracted parasitics:

| run | cells | macros | area (um2) | utilisation | WC setup | WC hold | BC setup | BC hold | DRC | unrouted nets | wall time | measured by |
|---|---|---|---|---|---|---|---|---|---|---|---|---|
| `regs` | 5,709 | 0 | 661 | 45 % | 725.9 | 11.9 | 1,086.7 | 11.3 | 0 | 0 | 31 min | `make pnr` |
| `sched_queue` | 13,533 | 18 | 2,906 | 20 % | 813.6 | 70.1 | 1,241.2 | 23.1 | 0 | 0 | 74 min | `make pnr` |
| `enc_crc` | 9,495 | 0 | 1,150 | 44 % | 415.7 | 18.8 | 1,118.8 | 13.7 | 0 | 0 | 106 min | `make pnr` |
| `sched_admit` | 18,692 | 0 | 2,405 | 45 % | 237.7 | 55.6 | 868.9 | 21.8 | 0 | 0 | 86 min | `make pnr` |
| `sched_launch` | 23,822 | 7 | 4,465 | 48 % | 294.7 | 12.5 | 864.9 | 5.6 | 0 | 0 | 158 min | `make pnr` |

Cells are the placed standard cells with tap cells, buffers and hold buffers,
and without fill cells. Utilisation is that of the placed cells and macros in
the core. The wall time runs from the start to the end of each run's flow.
The machine was shared with full-size synthesis runs, gate-level simulation
builds and proofs during every run, so the wall times are several times those
of an idle machine. `regs` and `enc_crc` ran one at a time with three cores,
at one-minute load averages of 6 at the start of `regs` and 14 to 29 after it
on the eight cores (`uptime`, read every few minutes), with up to the whole
23 GB of memory in use. The `regs` run was made twice, first by hand with the
flow command that `make pnr` issues and then by `make pnr` itself (load 12 at
its start and 7 at its end), with the same figures, and the row gives the
second run's wall time. The later runs went two at a time, each as its own
`make pnr PNR_RUNS=<run> PNR_CORES=2`, at one-minute load averages of 10 to
17 (read every five minutes) and 8 to 22 GB of memory available. The
detailed routers of `sched_queue` and `sched_launch` held 5.5 to 6.6 GB each.

The worst paths of `regs` run from `s_axil_wdata` to the decode ring's
producer index (WC setup), from the `cycle` input to `s_axil_rdata` (WC hold)
and from `enc_cons_advance` to the encode ring's consumer index (BC hold), so
none of its worst paths is internal to the unit. The worst WC setup path of
`enc_crc` runs from its job's payload length register to the parity
register, and its hold paths start at input ports. The worst setup path of
`sched_queue` runs from a macro's read row register to the `head_start`
output and its hold paths start at `rst`. Of its 13,533 cells, 6,108 are
hold buffers that clock tree synthesis placed between its input ports and
the 18 macros that they write (908 cells before placement), in chains of
`BUFx2` cells of about 12.6 ps each at the fast corner. The worst setup path
of `sched_launch` ends at the `rr_start` output, its WC hold path runs from
the `occ_query_buffer` input to the `rr_buffer` output, and its BC hold path
from the pending queue's write pointer to a macro's write address. It has
7,076 hold buffers (13,174 cells before placement). The worst WC setup path
of `sched_admit` runs from a done-time register of its third stage to the
`commit_done` output and its WC hold path is internal (`s1_engine_done` to
`s2_engine_done`). It has 2,014 hold buffers (10,838 cells before placement).

The partial-sum unit, the scheduler's latency unit and the UE build's rate
recovery are past 40,000 cells at their shipped sizes (fsl_psum 90,175 at
DEC_N_MAX 512 and LIST_SIZE 8, fsl_sched_latency 41,524 at DEC_N_MAX 512,
fsl_ratercv 41,835 at DEC_N_MAX 512), so they are laid out at a smaller N as
the runs `psum_l8_n64`, `sched_latency_n256` and `ratercv_n256` above. Each
keeps its structure at the smaller size: fsl_psum keeps all eight paths and
the 64 processing elements' width, fsl_sched_latency its own fsl_construct and
its cache, and fsl_ratercv both engines, although its RAMs, of 4,096 bits or
less at N = 256, are flops there and not macros.

Some parts cannot be laid out whole at any legal parameter set and must first
be split into sub-modules. Their cells before placement were counted with the
same `make synth` rule:

| part | parameters | cells | flops | macros |
|---|---|---|---|---|
| fsl_dec, the whole engine | DEC_N_MAX 32, LIST_SIZE 2 | 93,347 | 13,007 | 27 |
| fsl_pe (one module) | DEC_N_MAX 32, LIST_SIZE 2 | 70,595 | 6,005 | 0 |
| fsl_sched_record, the record merge | ENGINES 2, ENC_SOURCES 3 | 46,936 | 6,642 | 0 |
| fsl_sched_record | ENGINES 2, ENC_SOURCES 1 | 40,692 | 6,643 | 0 |
| fsl_sched_record | ENGINES 1, ENC_SOURCES 1 | 42,214 | 6,643 | 0 |
| fsl_enc_cache, alone | SLOTS 4, SLOT_W 2, USERS_W 2 | 250,773 | 43,697 | 0 |

fsl_pe is past 40,000 cells at its smallest sizes. fsl_sched_record keeps its
16 entries of 390-bit records at every source count. fsl_enc_cache builds its
own fsl_construct at N = 1,024 (38,097 cells as `construct_n1024`) next to a
leaf map of 9 banks of 64-bit words, 18,432 bits of flops even at SLOTS 2.
fsl_enc_back (56,744 cells in `make synth`) has no parameters. The engine's
sequencer and channel buffer and the scheduler's parser, timer and engine
trackers have no run either. The engine is covered only by its `path_l8`,
`psum_l8_n64`, `crc_l2` and `crc_l4` runs.

## Known issues

- `make gates-top` has not yet given a result. The first build verilated
  the whole netlist with the bench in one run, which was stopped after about
  37 CPU minutes (50 minutes wall) without finishing, so the bench is now
  built with each mapped part as a Verilator block of its own. Two blocks at a
  time took all the free memory of the shared machine (each block run held 3
  to 4 GB next to the top run's 4.6 GB) and were stopped. In the run with
  one block at a time the construction block took about 3 CPU minutes, and
  the top run was then ended by the kernel's out-of-memory killer while a
  block run left over from the stopped build still held memory. The engine
  block run went on alone and was stopped after 14 CPU minutes unfinished.
  Each block run reads every netlist, which is what makes it large. The
  build still has to be run on a machine with about 10 GB free.
- Only the reduced UE build (one engine, `DEC_N_MAX` 128, L = 2) has been
  checked at gate level (`make gates`). The netlists of the shipped UE and
  gNB builds have not been simulated, and the gate-level bench runs without
  the bound checkers, which read signals inside the RTL.
- `lint-tb-top` lints the top-level bench at the shipped builds' parameters
  only, not at the reduced build of `top_gates_loopback` and `make gates`.
- The encoder's interval in a long run holds only while memory answers
  record writes soon enough, a condition that Encode timing states. Trial
  runs of 60 DCI jobs at N = 256 (not committed cases) met 2I = 9 on every
  pair with write responses up to 12 cycles after the last data beat, and
  measured 10.55, 12.15 and 16.15 cycles on average (12, 16 and 26 at most)
  with 16, 20 and 30 cycles. Those figures follow the record writer's four
  outstanding writes, about (L + 5)/4 cycles a record for a write response
  time of L, rather than the 16 encode result credits. Memory slower than
  about 13 cycles to answer a write therefore paces a long encode run, and
  more outstanding record writes would be needed to meet 2I there.
- The UE top's worst flop-to-flop path has 116 ps of setup slack before
  placement (`make synth-top`, run `top_ue1`), short of the 200 ps aimed at
  for runs without wires. It runs from a scheduler register through the
  load-start queue's start test (a serial-order compare of 32-bit cycles,
  added with the reservation of jobs refused `LATE`) and the scheduler's
  `rr_start` output into `k_reg` of rate recovery, 42 cells. The same
  path had 425 ps in the top run made before that change. Registering
  `rr_start`, or computing the start test a cycle ahead, would restore the
  margin and has not been done. Both tops' worst paths start at the
  `symbol_strobe` port (21 ps and 68 ps with its 400 ps input delay).
- The engines met the clock only after the `fsl_pe` pipeline and the
  per-bank stage RAM control registers (at N = 1024 the chip enables of the
  96 macros of the eight stage banks missed by 3,607 ps when they were
  decoded from the sequencer's stage register). With them both engines have
  over 500 ps of setup slack before placement (`make synth-dec`).
- The UE engine is 725,199 cells with 85,839 flops at N = 512
  (`make synth-dec`), far past the flow's size for a whole-unit layout, and
  its synthesis took 122 minutes on a loaded machine. Of the 6,700 flops
  left in `fsl_crc`, 2,624 are the double-buffered inverse table and 1,912
  the decision store, which stay registers because of their access patterns
  (architecture, Memories).
- The sequencer's F and G strobes are still decoded from its instruction
  register in their own cycle, and each drives the enables of thousands of
  flops in `fsl_pe`: `fg_compute` those of the stage, node and bank result
  registers (about 16,000), `fg_load_reg`, `fg_load_upper` and
  `fg_load_lower` those of the operand registers (4,096 or 8,192), and
  `node_load` those of the node and reduction registers (6,848 at L = 8).
  Each registered read select of `fsl_pe` drives 1,536 crossbar gates.
  Synthesis buffers these nets, and both engines meet the clock with them
  (their worst paths run from the sequencer's stage register into the node
  registers), but they do not yet follow the rule of the stage RAM
  controls: a register of their own per slot, loaded a cycle ahead.
- Three other stores take controls decoded in their own cycle, each
  driving at most 32 macros. The occasion buffer of `fsl_llr_buf` decodes
  its write enable and address from the stream handshake and writes
  `s_axis_llr_tdata` straight from the block's port into the 24 macros of
  its four banks. Its run meets hold on that path by 70.9 ps only because
  the port drives eight macro pins (a separate sta query on the run's
  netlist, not a make target). The read side of the coded-bit deinterleaver
  (`fsl_ratercv_triangle`) drives the chip enables and addresses of its 16
  banks (32 macros) from one read flag and one address register through one
  or two gates, and the CRC row table of `fsl_crc` reads three
  register-file macros at an address decoded in its own cycle. All three
  meet the clock in their unit runs.
- `make pnr` has not yet run its list to the end. Of its 18 runs `regs`,
  `sched_queue`, `enc_crc`, `sched_admit` and `sched_launch` have a clean
  row. `llr_buf` failed twice and is
  not run again. Its first run, with a 2 um macro halo, stopped in detailed
  placement, because the macro placer had left channels of 4 to 5 um between
  its 24 macros and 47 cells placed or buffered into them could not be
  legalized. Its second run, with a 5 um halo at 25 % utilisation, stopped in
  clock tree synthesis with `RSZ-0060`: hold repair had reached the resizer's
  budget of 3,190 buffers with a worst hold slack of -114.6 ps left, from
  -406.6 ps on 1,115 endpoints, the worst of them macro data pins written
  from `s_axis_llr_tdata`. Its best figures are those after detailed
  placement in that run: 564.2 ps of WC setup slack and -2.6 ps of BC hold
  (on ideal clocks, `s_axis_llr_tdata` to a macro's `wd_in`). The larger hold
  budget of `syn/pnr_cts.tcl` came after that run. `sched_queue` also needed
  two runs, because its first stopped in macro placement (`MPL-0065`, its 18
  macros and their halos did not fit in a core at 40 % utilisation). The
  first run of `sched_admit` stopped in clock tree synthesis on a wrong hold
  budget setting (400 %, past the resizer's limit of 100 %), not on the
  design, and its second run is the row. The runs after `sched_launch` in the
  list were not finished when this table was written. The reduced runs `ratercv_n256`,
  `psum_l8_n64` and `sched_latency_n256` have not been run. fsl_pe,
  fsl_sched_record, fsl_enc_cache and fsl_enc_back have no legal parameter
  set under 40,000 cells and have no layout run until they are split into
  sub-modules (see Place and route). Before `make pnr`, `fsl_path` at list
  size 4 had been taken through layout by hand.
- The SDC's 20 ps minimum input delay is taken against a clock that reaches
  the unit's own sinks about 130 to 200 ps later once the clock tree is
  built (`enc_crc` and `sched_queue` runs), so every path from an input port needs hold buffers in unit layout
  runs. `sched_queue` has 6,108 of them for 908 cells of logic,
  `sched_launch` 7,076 for 13,174 and `sched_admit` 2,014 for 10,838. An input delay that includes the launching block's own
  clock latency would remove most of them.
- The scheduler's "predicted completion equals the actual one" is not yet
  shown from reset through two records of each engine. The launch-and-tracker
  part is proved unbounded under the decision's contract
  (`fsl_sched_issue-prove`, k-induction, in CI, with its cover reaching two
  records of each engine at step 20), but the contract itself is checked
  only from reset in the whole scheduler, to depth 12 in CI
  (`fsl_sched-bmc.d12`, the first commit at most), and the two commits of
  each engine that the requirement's two records need were not reached by
  the decision harness's cover within 24 steps (`fsl_sched-contract_cover`,
  outside CI). Its bounded run (`fsl_sched-contract`, four jobs, no record
  path) passed steps 0 to 16 in 235 s and was stopped in step 17 after
  about 750 s. The whole-scheduler k-induction (`fsl_sched-prove`) failed
  on unreachable states of the load-start queue and the free-time stamps in
  its last run (on the 64-entry queue, not repeated on the committed
  harness), and no invariant reads the decision unit. The bounded and
  contract runs of the whole scheduler were last made before the schedule
  spacing C_SCH and the reservation for a job refused `LATE` were merged,
  except `fsl_sched-bmc.d12`, which passed on the merged RTL. Neither
  whole-scheduler cover (`cover`, `cover_two`) has completed. The
  launch-and-tracker proof runs at an 8-bit cycle counter and a two-entry
  load-start queue built as registers, so the shipped RAM form of that
  queue is not in it, and it pushes admissions only, so the reservations
  that enter the load-start queue are not in it either (the concurrent
  twin in `fsl_sched_order_chk` counts them); its run at four entries
  (`fsl_sched_issue-prove_four`) was not finished.
- The encode completion ring is not checked in CI through two encode
  records. `fsl_ring_cpl-bmc` runs the decode-only completion harness, and
  the encode completion harness (`fsl_ring_cpl-bmc_enc`,
  `fsl_ring_cpl-cover_enc`) is in `make formal` only: its cover had not
  reached two decode and two encode records written by step 15 after
  about 1,000 s. On the fetch side both submission rings pass two descriptors
  in CI.
- The ring proofs are not unbounded. The k-induction and pdr runs of both
  ring harnesses (`fsl_ring-prove`, `fsl_ring_enc-prove`,
  `fsl_ring_cpl-prove`, `fsl_ring_cpl-prove_enc`) are in `make formal`
  only and have not finished: the whole-path ring induction was stopped
  undecided after about 22 minutes in an earlier form, and the completion
  harness's induction was stopped unfinished after 1,420 s with yices and
  570 s with bitwuzla. The completion-side harness rests on the fetch
  unit's contract, which `fsl_ring-bmc` and `fsl_ring_enc-bmc` check from
  reset to depth 17 only.
- The lazy-copy proof in `make formal` cuts the SRAM stage banks, which do
  not exist at N = 32. The ownership shadow in the engine bench's checkers
  covers them in simulation only.
- The FER target names py3gpp's floating-point list decoder at the same list
  size, which py3gpp 0.6.0 does not have. The project's floating-point CA-SCL
  decoder stands in for it (see Reference model), and `make fer` measures
  against it only.
- One cover point of the test plans is never hit and is listed in
  `dv/tests/known_failures.txt`: `c_payload_read_decode_queue_full` (no case
  issues an encode payload read while the decode queue cannot reserve an
  entry, although the design review cites `top_enc_full_decode_queue` for
  it). `c_irq_by_timer` and `c_deadline_one_under` are hit once each. Three RTL branches that no case
  reaches are neither excluded nor removed yet: the sequencer's schedule
  that starts with `END` (`fsl_dec_seq.v`), the `f` clamp of a magnitude of
  128 in `fsl_pe.v`, and the `default` arm of `fsl_sched_latency.v`'s state
  machine. `make coverage` merges whatever data the test runs left, so after
  an RTL change it must follow a full `make test`.
- A job refused `LATE` because it came after its scheduled cycle reserves
  the time it would have had there, so the completion of a job on schedule
  does not depend on when memory answered the descriptors ahead of it, and a
  job late by x cycles makes at most ceil(x / 28) - 1 later jobs late
  (`top_late_*` cases in `make test-top`). The specification leaves three
  exceptions. A job decided after three later strobes, more than two symbol
  periods late, reserves nothing and the jobs behind it are scheduled from
  its decision cycle (`top_late_strobes_lost_*`). A job decided more than
  2^(CYCLE_W - 2) cycles after its tick reserves nothing, and a schedule
  term more than 2^(CYCLE_W - 2) cycles old counts as absent (no top-level
  case for either, model tests only).
- With a 16-bit cycle counter, a chain of about 1,000 decisions on one tick
  without a strobe, C_SCH = 32 cycles apart, lets done minus tick pass 2^15,
  and the deadline compare wraps. The shipped 32-bit counter would need 2^26
  decisions.
- An encode `BUS_ERROR` record can pass the `DONE` record of an earlier
  started encode job. The specification states this; carrying the error
  through the encoder's ordered path would keep issue order.
- The top-level bench keeps armed read-error injections across a reset, so
  a case must not read the same payload address again after a reset; the
  random case generator avoids it. The ring checker matches records to jobs
  by `TAG`, so a case that reused a decode `TAG` while an earlier job with
  it is open could be judged wrongly; every committed case uses distinct
  tags.
- A RAW code at N <= 64 whose root is a node (all frozen, all payload, or one
  leaf from either) cannot be decoded since the engine lost its root node
  load. RAW is refused at the top level, and `a_no_root_node` of
  `fsl_pe_chk` flags such a schedule in the engine bench, but the engine
  does not refuse it at its input.
- `.ci/run` took 33.1 minutes on six cores of a shared machine, against the
  aim of 30 minutes on eight, and 72.8 minutes on two (see Build and test).
  Neither run was of the final commit (the two-core one had failing cases
  and proofs, the six-core one a cover point that was not hit), and the
  final commit has not been timed as a whole. The compilation of the
  coverage-instrumented benches is most of the test step.
- Testbench lint leaves Verilator's style warnings off (declaration
  initializers, blocking assignments in clocked bench processes, several
  checkers in one file, unread fields of watched buses). The RTL is linted
  with them on.
- In RAW mode (directed engine tests only) the payload output carries the
  first 192 information bits, so a RAW test with more than 192 information
  bits cannot compare the rest.
