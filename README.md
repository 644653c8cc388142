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
  entries matched at read-out, and an LFSR recheck. List sizes 2, 4 and 8, N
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
of each case's `cfg.txt`, and reports the cases listed in
`dv/tests/known_failures.txt` (one line and reason each) without failing.
`test-dec` splits the cases of each engine build into chunks of about equal
decode cycles that run back to back, and the first chunk of each build also
runs the reset tests. `make mutants` runs `JOBS` rows at a time, each on its
share of the cores and against the single case or seed that kills it, and
fails on a killed row that survives and on any row that is neither killed,
proved equivalent nor waived. Compiling the benches takes most of the time.

The figures below are the times that `make ci` printed in one `bash .ci/run`
on a clean clone with eight cores (`JOBS` = 8), on a machine that was also
running a batch of engine frames on two cores (load average 4 to 9). The run
was made one commit before three mutant rows got the tests that kill them
(m010, m015 and m036, each run alone since), so its `mutants` target failed on
those three and passed every other row. A run restricted to two cores has not
been measured.

| target | wall time (s) |
|---|---|
| lint (the eight `lint-*` targets) | 61 |
| `test-construct` | 14 |
| `test-dec` | 98 |
| `test-enc`, `test-enc-front` | 87 |
| `test-common`, `test-model`, `test-scl` | 64 |
| `mutants` (40 rows, the 28 then marked killed run) | 979 |
| `test-path`, `test-ratercv` | 53 |
| `test-top` (37 cases, three benches) | 213 |
| elab (the eight `elab-*` targets, one after another) | 861 |
| `bash .ci/run` in all, with the package install | 2,457 (41 minutes) |

The longest mutant row is m024, whose encode case waits for its encode records
until the case's cycle limit, about 16 minutes at `-O0`. The elaboration
targets run one after another in Yosys.


| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on every file list with a `// top:` line; waivers are in `rtl/lint_waivers.vlt`, each with its reason |
| `make test` | model tests (`test-model`, `test-scl`), unit benches (`test-common`, `test-construct`, `test-path`, `test-ratercv`, `test-enc-front`, `test-enc`), the engine bench on every `dec_*` case (`test-dec`) and the top-level bench on every `top_*` case (`test-top`), all with assertions on and fixed seeds |
| `make elab` | Yosys elaboration of every build: fails on a latch, a combinational loop, or an undriven or multiply driven net |
| `make cases`, `make top-cases` | regenerate the committed vectors from the model (`make top-random-cases` writes only the seeded random top-level cases `top_random_*`) |
| `make sweep` | sweep every legal configuration through the model's schedule (schedule length, T_core, T_out) |
| `make test-dec-frames` | the engine against the model on a batch of 2,000 random frames (outside CI) |
| `make fer` | fixed-point model against the floating-point reference, 20,000 frames a point (outside CI, several CPU-hours) |
| `make mutants` | re-runs every killed row of `dv/mutants.tsv` (deliberate one-line test bugs, each planted only in a copy of the tree) against the test named in its row and fails if one now survives |
| `make formal` | SymbiYosys proofs at list sizes 2 and 4: the selector keeps the L smallest, lazy-copy safety at N = 32, and the engine's completion cycle, all unbounded by k-induction; the completion-slot accounting of `fsl_regs` with every firmware write allowed, unbounded by k-induction (`fsl_ring_room`): while any slot is reserved the completion ring keeps its base and size, `CPL_BUSY` reads set, and the written and reserved records fit in the ring; and two bounded runs with covers: the scheduler with two engine sequencers at N = 32, where every engine record carries OBSERVED equal to PREDICTED and to the engine's actual done cycle and `TIMING` never rises (`fsl_sched`), and the registers, descriptor fetch, record merge and record writer, where descriptors leave the decode ring in order and never from a failed read, records reach the completion ring in production order, each once, at consecutive slots and never over an unconsumed one, and `CPL_BUSY` reads set while a fetched job's record is unanswered (`fsl_ring`, encode ring idle), bounded to 31 and 25 steps; and the same path with both submission rings active and the encoder replaced by a stand-in (`fsl_ring_enc`), where encode descriptors also leave their ring in order and never from a failed read, payload beats and only they reach the encoder in issue order, encode records reach the completion ring each once in the encoder's order, and each write response returns its ring's result credit, bounded to 23 steps (outside CI) |
| `make synth` | synthesis and static timing on ASAP7 (outside CI); `make synth-<unit>` runs one unit's list of runs, for example `make synth-pe` for `fsl_pe` alone |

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
| UE blind search, 48 candidates at N = 512 with shared CCEs and PDCCH scrambling, first start tick to last completion | 28,070 cycles | 72,000 | `make test-top` (cases `top_blind_search_48` and `top_enc_stall_blind_search`, the second with `m_axis_enc` held throughout) |
| gNB back-to-back UCI decodes, 20 at N = 1024 with K up to 200, longest interval between consecutive completions with the record channel unstalled | 1,677 cycles | 3,000 | `make test-top` (case `top_gnb_back_to_back`) |
| predicted minus observed completion, every decode of every top-level case in both builds | 0 cycles | 0 | `make test-top` |
| engine done cycle, payload, status and metric against the model, every `dec_*` case in five builds | exact | exact | `make test-dec` |
| engine against the model on 2,000 random frames (seed 1), before the `fsl_pe` pipeline (not yet repeated after it) | 2,012 of 2,012 jobs equal | equal | `make test-dec-frames` |
| encoder streams against the model at the top level: DCI at every aggregation level, BCH, UCI with CRC6, PC bits and CRC11 across repetition, puncturing and shortening, loopback through the decoder | exact | exact | `make test-top` (`top_enc_*`, and `top_gnb_enc_*` in the gNB build) |
| encoder interval, first beats of DCI jobs k and k + 2 over 32 back-to-back jobs of a run of 36 on one tick (A = 40, E = 216, N = 256), every pair checked | 9 cycles at most, 8.97 on average | 2I = max(2W, W + 5, 2B, 2R) = 9 (interface specification, Encode timing) | `make test-top` (case `top_enc_rate_32`) |
| encoder interval as above over 36 jobs of a run of 40 at N = 64 (A = 12, E = 60), where the read data channel's 2R is the largest term | 8 cycles at most, 6.97 on average | 2I = 8 | `make test-top` (case `top_enc_rate_n64`) |
| encoder interval in back-to-back runs of one configuration with descriptors queued, unit bench | 20 of 20 pairs equal to the encoder's own pace max(2W, W + 5, 2B) | equal | `make test-enc` (`tb_enc`) |
| encoder start offset of a job waiting for its tick at an idle encoder | 2 cycles | | `make test-enc` (`tb_enc`) |
| decode time T_core + T_out, DCI A = 136 (K = 160), N = 512 | 1,355 cycles | | `make sweep` |
| longest schedule over every legal configuration | 370 words (store 384) | | `make test-construct` |

Scheduler and ring runs of `make formal`, measured on a shared, heavily
loaded machine (wall times are of that machine). A bound of D checks steps 0
to D - 1.

| run | result | depth | wall time |
|---|---|---|---|
| `fsl_sched-bmc` (abc bmc3) | no failure, read from a run at depth 35 that reached step 31 without failure after 45 minutes and was stopped in step 32 after 48 minutes | bounded, 31 | 36 minutes |
| `fsl_sched-cover` (btormc) | `DEADLINE` refusal at step 15, cancelled record (`INPUT_MISSING`) and admitted record (`FOUND`) of engine 0 at step 30, admitted record of engine 1 at step 34, in a run made before the encoder record inputs were tied off and not repeated since | stopped after step 35 | 21 minutes |
| `fsl_ring-bmc` (abc bmc3) | no failure | bounded, 25 | 44 minutes |
| `fsl_ring-cover` (btormc) | all five covers: a fetch error after a delivered descriptor at step 16, a write that fills the completion ring at step 22, a refusal and an engine record written and a `STATUS` read of `CPL_BUSY` clear after a record at step 26, two records written at step 27 | all reached by step 27 | 6 minutes |
| `fsl_ring_enc-bmc` (abc bmc3) | no failure, read from a run at depth 30 that reached step 22 without failure after 30 minutes and was stopped in step 23 after 35 minutes | bounded, 23 | 30 minutes |
| `fsl_ring_enc-cover` (btormc) | all six covers: a decode descriptor read outstanding as an encode descriptor is delivered at step 11, an encode fetch error after a delivered encode descriptor and a payload read ending in an error at step 13, a write that fills the completion ring at step 20, an encode record's write response at step 22, an encode record written after a decode record at step 26 | all reached by step 26 | 4 minutes |
| `fsl_ring_room-prove` (smtbmc yices) | passes | unbounded, k-induction at depth 6 | 2 minutes |
| `fsl_ring_room-cover` (btormc) | both covers: a ring filled by written and reserved records, and a resize of the idle ring from eight entries to two | all reached by step 8 | under a minute |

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
| fsl_crc, L = 8, downlink (was 153,343 cells before the ordinal-order table) | 59,278 | 6,681 | 3 | 726 | 15 min | `make synth-crc` |
| fsl_crc, L = 8, uplink (was 156,262 cells) | 60,933 | 6,726 | 3 | 576 | 14 min | `make synth-crc` |
| fsl_regs | 4,558 | 438 | 0 | 889 | | `make synth-job` |
| fsl_dma, before the encode ring | 11,285 | 2,466 | 7 | 1,014 | | `make synth-job` |
| fsl_llr_buf | 4,243 | 221 | 24 | 726 | | `make synth-job` |
| fsl_sched, UE | 84,523 | 13,658 | 25 | 510 | 7 min | `make synth-job` |
| fsl_ratercv, UE | 41,835 | 6,125 | 0 | 618 | 3 min | `make synth-job` |
| fsl_ratercv, gNB | 20,128 | 1,906 | 2 | 588 | | `make synth-job` |
| fsl_enc_front | 92,033 | 10,159 | 9 | 776 | | `make synth-enc` |
| fsl_enc_back | 56,744 | 3,695 | 0 | 984 | | `make synth-enc` |
| fsl_dec, N 512, L = 8, downlink, before the `fsl_pe` pipeline | 867,368 | 85,674 | 32 | -1,044 | 98 min | `make synth-dec` |
| fsl_top, UE, two engines, before the `fsl_pe` pipeline | 1,942,567 | 202,872 | 120 | -1,044 | 12 min after its parts | `make synth-top` |

## Known issues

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
- The engine missed the clock in its last full run (`make synth-dec`,
  DEC_N_MAX 512, worst setup slack -1,044 ps before placement), and every
  failing path was in `fsl_pe`: the node load from the channel buffer or
  the stage banks through the crossbar into the reduction registers, the F
  and G operand load through the crossbar, the pointer-row update, the stage
  registers and the metric update. `fsl_pe` has since been pipelined. Its
  operand reads use bank and stage selects registered on the instruction
  before, its node instructions reduce the results of the preceding F or G
  from per-slot node registers through balanced trees, and its stage and
  pointer-row writes use a registered write stage. The root node's channel
  word is taken on a second decode start cycle, so T_core grew by one cycle
  and no instruction cost changed. The run of `fsl_pe` alone at DEC_N_MAX
  512 and L = 8 (`make synth-pe`, run `pe_n512_l8`) has not completed on
  the pipelined RTL yet, so whether it closes is not known. The `fsl_dec`
  and `fsl_top` rows of the synthesis table predate the change. The rest of
  the engine (`fsl_crc`, `fsl_psum` with its one-cycle combine, `fsl_path`
  and the sequencer) closed with at least 300 ps in the last full run,
  which was made before the CRC unit was rebuilt.
- The engine is 867,368 cells at N = 512 (`fsl_pe` 431,195, `fsl_psum`
  88,752, and `fsl_crc` about 155,000 in that run, now about 60,000 by
  `make synth-crc` with the CRC row table in a register file). It is far past
  the flow's size for a whole-unit layout, and its synthesis takes about 98
  minutes. Of the 6,700 flops left in `fsl_crc`, 2,624 are the
  double-buffered inverse table and 1,912 the decision store, which stay
  registers because of their access patterns (architecture, Memories).
- The UE top misses the clock only inside the engines' `fsl_pe`
  (`make synth-top`). The gNB engine and top (`dec_n1024_l8_up`,
  `sched_gnb`, `top_gnb1`) and the encoder inside the top have not been
  synthesized, so `make synth` does not complete. The `fsl_ratercv, gNB` and
  `fsl_dma` figures predate the coded-bit deinterleaver and the encode ring.
- `make synth-job` stops at `fsl_sched` in both builds. The record merge
  keeps 16 records of 389 bits that up to six sources write in one cycle,
  which synthesis infers as a 6,224-bit memory, and the synthesis script
  refuses a writable memory of that size that no macro holds. The
  `fsl_sched` row predates the encoder's record sources. No other array of
  the scheduler is larger than the 4,096 bits from which a RAM wrapper maps
  to a macro.
- `fsl_dec` shows -2.2 ps of hold slack before clock tree synthesis (an input
  port straight into a RAM macro), which hold repair in layout is expected to
  fix. `fsl_dma` now registers its records before the result queue, which
  was its hold path, but `make synth-job` has not been run again.
- Only `fsl_path` at list size 4 has been taken through layout, with the
  OpenROAD flow on `syn/config.mk` and `syn/fsl.sdc`. There is no `make pnr`
  target yet.
- The scheduler and ring proofs are bounded (31, 25 and 23 steps), and
  `make formal` has not been run end to end. A pdr run of the whole ring path
  was stopped undecided after about 55 minutes and is not part of
  `make formal`. Only the completion-slot accounting of
  `fsl_regs` is proved unbounded. The scheduler proof replaces the latency
  unit by a stand-in with free figures, cuts each engine to its sequencer with
  a free legal schedule held to its job's T_core, and has no encoder records.
  The ring proof `fsl_ring` keeps the encode ring idle, leaves the decode
  ring's consumer index to the block, abstracts the job layer to records of
  popped jobs, and cuts the result queue to 16 entries. The encode ring proof
  `fsl_ring_enc` runs one decode engine and rings of one or two entries, the
  smallest at which both submission rings and the payload reads compete for
  the read channel and for the last completion slot. It cuts the result queue
  to 8 entries and replaces the encoder by a stand-in that gives each popped
  job one record in pop order within eight cycles. The first write response
  of an encode record can come at step 22, the last step checked, so the run
  checks the first encode record of a trace but not the order of two. The
  real encoder can produce a later job's refusal or `BUS_ERROR` before an
  earlier job's `DONE`, and the specification gives no order for encode
  records, so encode-ring order of the records is proved only for the
  stand-in's order. The concurrent twins (`fsl_top_completion_chk`,
  `fsl_top_ring_chk`) run in every top-level case, encode cases included.
  For encode records the twin checks only that each belongs to a delivered
  encode job that has no record yet, so it finds a duplicate or stray record
  but not a missing one.
  In `fsl_ring`, `a_desc_good` reads a descriptor bit that its memory model
  never sets, so it cannot fail. `fsl_ring_enc` checks the same property
  against the harness's own record of failed reads.
- The lazy-copy proof in `make formal` cuts the SRAM stage banks, which do
  not exist at N = 32. The ownership shadow in the engine bench's checkers
  covers them in simulation only.
- The FER target (within 0.25 dB of the floating-point list decoder at FER
  1e-2) has not been measured at 20,000 frames a point. Only short smoke runs
  of `make fer` have been made.
- Coverage and `make formal` are not part of CI.
- A clean-clone `.ci/run` restricted to two cores has not been measured.
- Testbench lint is not in `make lint`. Verilator `--lint-only` on the
  benches reports width warnings in `tb_top.sv`, `tb_dec.sv`,
  `tb_ratercv.sv` and three checkers besides style warnings.
- In RAW mode (directed engine tests only) the payload output carries the
  first 192 information bits, so a RAW test with more than 192 information
  bits cannot compare the rest.
