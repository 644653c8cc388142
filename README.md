# Felsite-SCL

Felsite-SCL is a 5G NR control-channel polar decoder block in Verilog-2005. It
runs CRC-aided successive-cancellation list decoding at list size 8 for mother
codes of 32 to 1,024 bits, and a scheduler places every decode on an engine at
admission, so the cycle on which each answer appears is known before the job
starts. Firmware drives it through descriptor rings in memory and an AXI4-Lite
register file.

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

Built and tested:

- Decoder engine (`rtl/dec`): 64 min-sum PEs per path for all list paths in
  lockstep, 8-bit saturating LLRs, per-path LLR banks with large stages in
  single-port RAM, lazy copy through pointer tables, rate-0, repetition,
  rate-1 and single-parity-check nodes of up to 64 leaves, a two-stage
  pipelined 2L-to-L selector, 12-bit saturating metrics normalized to a
  minimum of zero, CRC and parity-check bit handling, an RNTI list of up to
  four entries matched at read-out, and an LFSR recheck. List sizes 2, 4 and 8,
  N from 8 to `DEC_N_MAX`. Every decode ends on exactly
  `dec_start + T_core + T_out` cycles, whatever the data.
- Code construction in hardware (`fsl_construct`): N, the frozen set from the
  generated 1,024-entry reliability table with puncturing and shortening
  pre-freezing, parity-check positions, the input interleaver, the leaf map,
  the node schedule and the latency terms, in a run time that is a fixed
  function of the configuration.
- Job path and top level of the UE build (`rtl/job`, `rtl/fsl_top.v`): register
  file and rings, descriptor fetch with eight reads outstanding, occasion
  buffers with release by watermark, PDCCH descrambling and rate recovery in
  REG order at 16 LLRs per cycle, and the scheduler with start-tick gating,
  decision cadence, LATE and DEADLINE refusals, engine choice and timestamps.
- Coded-bit deinterleaving of UCI jobs in the gNB build
  (`fsl_ratercv_triangle`): a 16-bank triangle store written by columns and
  read by rows, one beat of up to 16 cells a cycle, ahead of de-selection with
  repetition combining, puncturing and shortening. The scheduler admits UCI
  jobs in the gNB build and counts both walks of the triangle in T_rr.
- A Python fixed-point reference model (`dv/model/fslmodel`) that gives
  payload, status, metric and every cycle figure, and generates the test
  vectors in `dv/tests/cases`.

- Encoder (`rtl/enc`): its own job queue and credits, descriptor checks,
  start gating on the tick with a latest start, payload reads into reserved
  slots, CRC, input interleaving, PC bits and the polar transform at 64 bits
  per cycle, sub-block interleaving, bit selection, the UCI coded-bit
  interleaver and the `m_axis_enc` stream, in both builds.


## Layout

| folder | contents |
|---|---|
| `rtl/` | RTL, the include files `fsl_defs.vh` and `fsl_ram_macros.vh` (the RAM macro table), one `.f` file list per build (`fsl_ue.f`, `fsl_gnb.f`) and per unit group |
| `dv/model/` | reference model and its tests |
| `dv/tb/`, `dv/sva/` | testbenches and bound SystemVerilog checkers |
| `dv/tests/cases/` | generated test vectors (`dec_*` engine cases, `top_*` top-level cases) |
| `dv/formal/` | SymbiYosys proofs |
| `doc/` | specification and design review |
| `syn/` | elaboration, synthesis and timing scripts, the SDC and the layout configuration |
| `scripts/` | vector generators, table generators, FER and mutation scripts |

## Build and test

The tools are Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys, and
Python 3.11 with the packages in `dv/model/requirements.txt`
(`pip install -r dv/model/requirements.txt`).

The test command is:

```
make ci
```

It runs every lint, test and elaboration target one by one, prints the wall
time of each with the job count and the load average, and ends with a
`N passed, N failed` line. `bash .ci/run` installs the Python packages of
`dv/model/requirements.txt` into `build/ci/venv` and then runs `make ci`.

The test targets use every core (`JOBS`, which defaults to the count from
`nproc`). Each bench is built once per configuration. The benches that a target
needs are verilated at the same time, and their C++ is compiled by one make
with `JOBS` jobs, at `-O1` (`BENCH_CXX_OPT`), which takes about half the
compile time of Verilator's default `-Os` and simulates as fast. The cases and
seeds then run `JOBS` at a time, each with its own log. `test-top` builds one
bench per build and counter width, as named by the `build` and `cycle_w` lines
of each case's `cfg.txt`. `test-dec` splits the cases of each engine build into
chunks of about equal decode cycles that run back to back, and the first chunk
of each build also runs the reset tests. `make mutants` runs `JOBS` rows at a
time, each on its share of the cores and against the single case or seed that
kills it. Compiling the benches takes most of the time, and every case runs in
seconds to about two minutes.

The figures below are the times that `make ci` printed in one `bash .ci/run`
on a clean clone with eight cores (`JOBS` = 8), on a machine shared with other
jobs. The load average was about 20 at the start and 8 at the end, so they are
upper bounds and vary from run to run. A run restricted to two cores has not been measured yet.

| target | wall time (s) | load average at the end |
|---|---|---|
| lint (the six `lint-*` targets) | 124 | 16 to 20 |
| `test-construct` | 110 | 22 |
| `test-dec` | 592 | 20 |
| `test-common` | 33 | 17 |
| `test-model` | 11 | 17 |
| `mutants` | 811 | 13 |
| `test-path` | 34 | 13 |
| `test-ratercv` | 18 | 14 |
| `test-scl` | 17 | 12 |
| `test-top` | 153 | 13 |
| elab (the six `elab-*` targets) | 431 | 8 to 13 |
| `bash .ci/run` in all, with the package install | 2,415 | 20 at the start, 8 at the end |

The longest mutant row is m024, whose top-level case ends on the bench's
400,000-cycle watchdog and takes about 640 s at `-O0`. The elaboration
targets run one after another and take most of their time in Yosys.

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on every file list with a `// top:` line; waivers are in `rtl/lint_waivers.vlt`, each with its reason |
| `make test` | model tests (`test-model`, `test-scl`), unit benches (`test-common`, `test-construct`, `test-path`, `test-ratercv`, `test-enc`), the engine bench on every `dec_*` case (`test-dec`) and the top-level bench on every `top_*` case (`test-top`), all with assertions on and fixed seeds |
| `make elab` | Yosys elaboration of every build: fails on a latch, a combinational loop, or an undriven or multiply driven net |
| `make cases`, `make top-cases` | regenerate the committed vectors from the model |
| `make sweep` | sweep every legal configuration through the model's schedule (schedule length, T_core, T_out) |
| `make test-dec-frames` | the engine against the model on a batch of 2,000 random frames (outside CI) |
| `make fer` | fixed-point model against the floating-point reference, 20,000 frames a point (outside CI, several CPU-hours) |
| `make mutants` | re-runs every killed row of `dv/mutants.tsv` (deliberate one-line test bugs, each planted only in a copy of the tree) against the test named in its row and fails if one now survives |
| `make formal` | SymbiYosys proofs at list sizes 2 and 4: the selector keeps the L smallest, lazy-copy safety at N = 32, and the engine's completion cycle, all unbounded by k-induction; and two bounded runs with covers: the scheduler with two engine sequencers at N = 32, where every engine record carries OBSERVED equal to PREDICTED and to the engine's actual done cycle and `TIMING` never rises (`fsl_sched`), and the registers, descriptor fetch, record merge and record writer, where descriptors leave the decode ring in order and never from a failed read and records reach the completion ring in production order, each once, at consecutive slots and never over an unconsumed one (`fsl_ring`), bounded to 31 and 25 steps; and a pdr run of the ring proof. The ring runs fail (see known issues) (outside CI) |
| `make synth` | synthesis and static timing on ASAP7 (outside CI) |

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
decoder (`dv/model/fslmodel/floatscl.py`, exact f in log-sum form, L = 8).
py3gpp has no list decoder. The nearest served package with a 5G list
decoder, sionna, installs here but pulls several gigabytes of machine-learning
wheels, and its 5G encoder has no parity-check bits, no 24 leading ones and no
RNTI mask, so it cannot serve as the reference for these codes.

## Measured results

| figure | value | target | measured by |
|---|---|---|---|
| UE blind search, 48 candidates at N = 512 with shared CCEs and PDCCH scrambling, first start tick to last completion | 28,046 cycles | 72,000 | `make test-top` (case `top_blind_search_48`) |
| predicted minus observed completion, every job of every top-level case | 0 cycles | 0 | `make test-top` |
| engine done cycle against the model, every `dec_*` case in five builds | exact | exact | `make test-dec` |
| engine against the model on 2,000 random frames (seed 1) | 2,012 of 2,012 jobs equal | equal | `make test-dec-frames` |
| decode time T_core + T_out, DCI A = 136 (K = 160), N = 512 | 1,354 cycles | | `make sweep` |
| decode time T_core + T_out, UCI A = 189 (K = 200), N = 1024 | 1,676 cycles | 3,000 per decode | `make sweep` (model only, see known issues) |
| gNB back-to-back UCI decodes, 20 at N = 1024 with K up to 200, longest interval between consecutive completions with the record channel unstalled | 1,676 cycles | 3,000 | `make test-top` (case `top_gnb_back_to_back`, gNB bench) |
| longest schedule over every legal configuration | 370 words (store 384) | | `make test-construct` |
| encoder streams against the model, every job of the unit benches (all three modes, E from N - 1 to 8,192) | exact | exact | `make test-enc` |
| encoder interval in back-to-back runs of one configuration, against the closed form of the interface specification | 20 of 20 pairs equal (six configurations) | equal | `make test-enc` (`tb_enc`) |
| encoder start offset of a job waiting for its tick at an idle encoder | 2 cycles | | `make test-enc` (`tb_enc`) |

Scheduler and ring runs of `make formal`, measured on a shared, heavily
loaded machine (wall times are of that machine). A bound of D checks steps 0
to D - 1.

| run | result | depth | wall time |
|---|---|---|---|
| `fsl_sched-bmc` (abc bmc3) | no failure | bounded, 31 | 26 minutes |
| `fsl_sched-cover` (btormc) | `DEADLINE` refusal at step 15, cancelled record (`INPUT_MISSING`) and admitted record (`FOUND`) of engine 0 at step 30, admitted record of engine 1 at step 34 | stopped after step 35 | 21 minutes |
| `fsl_ring-bmc` (abc bmc3) | no failure through step 23, then `a_record_room` fails at step 24, after a resize of the completion ring (see known issues) | bounded, 25 | 24 minutes |
| `fsl_ring-cover` (btormc) | all four covers: two records written at step 16, a refusal and an engine record written at step 23, a fetch error after a delivered descriptor at step 25, a write that fills the completion ring at step 26 | all reached by step 26 | 3 minutes |
| `fsl_ring-prove` (abc pdr) | fails: `a_record_room` at step 26, after a resize of the completion ring (see known issues) | unbounded, not proved | 20 minutes |

The first engine record of the scheduler proof can appear at step 30, so the
bounded run checks the record of one job on engine 0. Engine 1's first
record (step 34) and a second job on one engine lie past its bound.

Synthesis and static timing on ASAP7 at the slow corner (RVT), 2,083 ps
clock, before placement and without wires, so these slacks are optimistic.
`make synth` maps the engine with its hierarchy kept and builds each top from
the netlists of its engine, scheduler, rate recovery and construction units,
which sta links and times as one design. Wall time is yosys plus sta on the
shared build machine, given for the runs made with the current flow:

| unit | cells | flops | macros | worst setup slack (ps) | wall time | measured by |
|---|---|---|---|---|---|---|
| fsl_construct, DEC_N_MAX 512 | 30,733 | 4,308 | 0 | 1,170 | 2 min | `make synth-construct` |
| fsl_construct, DEC_N_MAX 1024 | 37,890 | 5,696 | 0 | 1,167 | | `make synth-construct` |
| fsl_path, L = 8 | 15,228 | 659 | 0 | 643 | | `make synth-path` |
| fsl_crc, L = 8, downlink (was 153,343 cells before the ordinal-order table) | 89,900 | 14,870 | 0 | 729 | | `make synth-crc` |
| fsl_crc, L = 8, uplink (was 156,262 cells) | 92,320 | 14,915 | 0 | 601 | | `make synth-crc` |
| fsl_regs | 4,558 | 438 | 0 | 889 | | `make synth-job` |
| fsl_dma, before the encode ring | 11,285 | 2,466 | 7 | 1,014 | | `make synth-job` |
| fsl_llr_buf | 4,243 | 221 | 24 | 726 | | `make synth-job` |
| fsl_sched, UE | 84,523 | 13,658 | 25 | 510 | 7 min | `make synth-job` |
| fsl_ratercv, UE | 41,835 | 6,125 | 0 | 618 | 3 min | `make synth-job` |
| fsl_ratercv, gNB | 20,128 | 1,906 | 2 | 588 | | `make synth-job` |
| fsl_enc_front | 92,033 | 10,159 | 9 | 776 | | `make synth-enc` |
| fsl_enc_back | 56,744 | 3,695 | 0 | 984 | | `make synth-enc` |
| fsl_dec, N 512, L = 8, downlink | 867,368 | 85,674 | 32 | -1,044 | 98 min | `make synth-dec` |
| fsl_top, UE, two engines | 1,942,567 | 202,872 | 120 | -1,044 | 12 min after its parts | `make synth-top` |

## Known issues

- One of the 34 mutants in `dv/mutants.tsv`, m015 (`fsl_ratercv`), survives
  its test and has neither a killing test nor a proof, so `make mutants`
  fails. It repeats the setup strobe on every idle cycle. Its row names the
  UE bench (`mutant-ratercv`), where it survives, and its miter at the UE
  parameters (`scripts/mutants.py --miter m015`, with starts only while idle
  as the unit's checker requires) did not close in 900 seconds with
  `abc scorr; pdr`, and k-induction with smtbmc failed its induction step at
  depth 20. In the gNB build the fault is real: after a UCI job the repeated
  strobe restarts the coded-bit deinterleaver, and the gNB bench
  (`make mutant-ratercv-gnb` on the faulty copy) fails on `a_write_once` in
  `fsl_ratercv_triangle_chk`. The row needs that bench as its test. m004,
  m006, m026 and m034 were proved equivalent by the miter at default
  parameters (`fsl_path` at L = 8 for m004 and m006). Four more were proved
  equivalent with eqy, and two are waived with their reasons in the table.

- The `fsl_ratercv, gNB` synthesis figure was measured before the coded-bit
  deinterleaver was added and has not been run again.
- The FER target (within 0.25 dB of the floating-point list decoder at FER
  1e-2) has not been measured at 20,000 frames a point. Only short smoke runs
  of `make fer` have been made.
- Coverage and the formal target are not yet part of CI.
- The engine misses the clock (`make synth-dec`, DEC_N_MAX 512, worst setup
  slack -1,044 ps). Every failing path is in `fsl_pe`, and each one is a
  single-cycle step whose length the specification fixes through the
  instruction costs: the node load from the channel buffer (-1,044 ps) or
  from the stage banks selected by the sequencer's stage register (-945 ps)
  through the crossbar into the magnitudes, sums, parities and
  eight-element minimum of the reduction registers, the F and G operand load
  through the crossbar (-790 ps), the pointer-row update (-730 ps), the stage
  registers (-525 ps), and the metric update from the reductions (-595 ps).
  Closing them needs another cycle in the node load and the operand load,
  which changes the instruction costs, T_core, the model, the sweep and every
  committed vector together. The rest of the engine (`fsl_crc`, `fsl_psum`
  with its one-cycle combine, `fsl_path` and the sequencer) closes with at
  least 300 ps.
- The engine is 867,368 cells at N = 512: `fsl_pe` 431,195 with its eight
  stage-bank wrappers of 15,622 cells each, `fsl_crc` about 155,000 (mostly
  the eight random row reads of each fold beat and the c-register writes)
  and `fsl_psum` 88,752. It is far past the flow's size for a whole-unit
  layout, and its synthesis takes 98 minutes, 48 of them in abc on
  `fsl_pe`. It needs a smaller design before layout.
- The UE top misses the clock only inside the engines' `fsl_pe`, on the
  paths and with the slack of the engine run (`make synth-top`). Every other
  path of the block, between units included, closes with at least 300 ps.
  The gNB runs (`dec_n1024_l8_up`,
  `sched_gnb`, `top_gnb1`) have not been made, so the gNB engine and block are
  untimed. `fsl_sched` still holds 13,658 flops in the UE build.
- `fsl_dma` and `fsl_dec` show a small negative hold slack (an input port
  straight into a register-file or RAM macro, -2.2 ps in `fsl_dec`) before
  clock tree synthesis, which hold repair in layout is expected to fix.
- `fsl_dma` showed a small negative hold slack before clock tree synthesis
  (an input port straight into a register-file macro). Records are now
  registered before the result queue, but `make synth-job` has not been run
  again to confirm it.
- `fsl_crc` is still about 90,000 cells at L = 8 (`make synth-crc`), with
  about 14,900 flops, most of them in the double-buffered CRC and inverse
  tables, which could move behind RAM wrappers.
- Only `fsl_path` at list size 4 has been taken through layout, with the
  OpenROAD flow on `syn/config.mk` and `syn/fsl.sdc`. There is no `make pnr`
  target yet, and every other unit is past the flow's size for a whole-unit
  layout or has not been tried. `make synth` fails while the engine misses
  the clock.
- The scheduler and ring proofs of `make formal` are bounded. Their bounds
  are the depths that the runs above reached in about half an hour. The two
  bmc runs and the scheduler cover run were made with larger bounds (64, 40
  and 64) and stopped, so `make formal` with the committed bounds has not
  been run end to end. The
  scheduler cover run included two covers of a second record on one engine,
  which were not reached by step 35 and have been removed.
  The scheduler proof replaces the scheduler's latency unit by a
  stand-in that follows its queue handshake with free figures (T_rr and
  T_load free with T_load >= T_rr, T_core a free constant per configuration
  class, T_out from K), cuts each engine to its sequencer with a free legal
  schedule held to its job's T_core, takes free strobes carrying the cycle
  count as `slot_time`, and free occasion and result inputs. Its engine done
  does not depend on the list size, so it covers L = 2 and 4 alike. The ring
  proof takes free register writes (ring sizes up to 4 entries, completion
  indices kept consistent), in-order AXI read data and write responses with
  free responses, free queue pops and records whose tags are a sequence
  count, and keeps the encode ring idle. Its result queue is cut from 128 to
  16 entries, which the in-flight check keeps from overflowing.
- The ring proof fails `a_record_room`, at step 24 in the bmc run and at
  step 26 in the pdr run. In the bmc trace, firmware sets a completion ring
  of 4 entries and enables the rings, a descriptor is read (reserving a
  completion slot), and `CPL_EN` is cleared. With no record produced yet, so
  `CPL_BUSY` clear, and both completion indices at 0, a size write of 0 (one
  entry) is accepted, as the specification allows. `CPL_EN` is set again,
  two records are produced and both are written to slot 0 (expected: the
  second write waits until firmware consumes the first, observed: its
  address is issued with `CPL_CONS` still 0). The specification lets
  firmware resize a disabled completion ring that is not busy, but says
  nothing of slots reserved at the old size, so either firmware must not
  resize while slots are reserved or the reserved slots must count in
  `CPL_BUSY`. The pdr trace also shows `CPL_BUSY` clear for the two cycles
  in which a produced record passes through the record merge, although it
  is specified as set while a record waits to be written, and a size write
  is accepted in that window. Both runs stay in `make formal` and fail until
  the specification settles the case.
- The concurrent twins of the scheduler and ring proofs
  (`fsl_top_completion_chk`, `fsl_top_ring_chk`) are bound into the
  top-level bench and pass on all 17 top-level cases (`top_idle_gap` on the
  16-bit counter bench, the others on the 32-bit one).
- The lazy-copy proof in `make formal` cuts the SRAM stage banks, which do
  not exist at N = 32. The ownership shadow in the engine bench's checkers
  covers them in simulation only.
- In RAW mode (directed engine tests only) the payload output carries the
  first 192 information bits, so a RAW test with more than 192 information
  bits cannot compare the rest.
