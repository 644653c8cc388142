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

It runs the lint targets as one step and the elaboration targets as one step,
each `JOBS` at a time with one PASS or FAIL line per file list top line and per
bench, and then the test targets one after another. It prints the wall time and
CPU seconds of each step with the job count and the load average, and ends with
a `N passed, N failed` line. `bash .ci/run` installs the Python packages of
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
Every top-level case stops at its own cycle limit, the model's last event in
each phase plus an eighth and 10,000 cycles (see `dv/testplan_top.rst`), so a
case that waits for a record that never comes fails within a few tens of
thousands of cycles.
`test-dec` splits the cases of each engine build into chunks of about equal
decode cycles that run back to back, and the first chunk of each build also
runs the reset tests. `make mutants` runs `JOBS` rows at a time, each on its
share of the cores and against the single case or seed that kills it, and
fails on a killed row that survives and on any row that is neither killed,
proved equivalent nor waived. Compiling the benches takes most of the time.

The lint and elaboration targets were timed one at a time with `JOBS` = 2 on
a machine shared with other builds (load average 5 to 26). The figures are CPU
seconds (user plus system).

| target | CPU (s) |
|---|---|
| `lint-fsl_*` and `lint-path` (RTL) | 84 |
| `lint-tb-*` (19 bench builds) | 145 |
| `elab-fsl_ue` | 297 |
| `elab-fsl_dec` (four top lines) | 241 |
| `elab-fsl_gnb` | 214 |
| `elab-fsl_enc` (two top lines) | 128 |
| `elab-path` | 107 |
| the other elaboration targets | 9 |

The elaboration step needs about 1,000 CPU seconds in all. With eight jobs
its wall time is that of the longest top line, `elab-fsl_ue`, and with two
about half the total.

Every step of `make ci` was then run one after another on a clean clone
restricted to two cores (`taskset -c 0,1`, so `JOBS` = 2), each under
`/usr/bin/time`, with the Python packages of an existing environment in place
of the install of `.ci/run`. The machine was shared with other builds, at load
average 11 to 32 on its eight cores, so the wall times are longer than on an
idle machine. The CPU seconds are user plus system.

| step | wall time (s) | CPU (s) |
|---|---|---|
| lint (RTL and benches, two at a time) | 188 | 218 |
| `test-top` (37 cases, three benches) | 1,260 | 1,116 |
| `test-dec` | 578 | 802 |
| `test-enc`, `test-enc-front` | 101 | 147 |
| `test-construct`, `test-common` | 66 | 114 |
| `test-path`, `test-ratercv` | 116 | 198 |
| `test-model`, `test-scl` | 49 | 47 |
| `mutants` (30 killed rows, two at a time) | 2,395 | 4,416 |
| elab (two at a time) | 742 | 951 |
| in all | 5,495 (92 minutes) | 8,009 |

The CPU total puts the floor of a two-core run at about 67 minutes. Row m024
alone took 236 s (250 CPU s). It used to take about 16 minutes, because its
encode case waited 400,000 cycles for encode records that the planted fault
never lets the block produce. The case now fails on its cycle limit of 20,661
cycles, and nearly all of the row's time is the `-O0` build of its bench. The
longest rows are now the seven top-level rows (about 260 to 320 s each,
mostly the bench build). Row m002 took 532 s in that run, because the
construction bench waited out every case's time-out in turn; `mutant-construct`
now passes `+stop_after=1`, which ends the bench at its first failure, and the
row takes 15 s.


A clean-clone `bash .ci/run` on eight cores (`JOBS` = 8), with the empty home
directory CI uses, took 25 minutes 15 seconds, on a machine that was also
running one or two synthesis jobs (load average 2.5 to 9). Its steps, as
`make ci` printed them:

| step | wall time (s) | CPU (s) |
|---|---|---|
| lint | 82 | 186 |
| `test-construct` | 17 | 84 |
| `test-dec` | 137 | 839 |
| `test-enc`, `test-enc-front` | 77 | 129 |
| `test-common` | 8 | 25 |
| `test-model`, `test-scl` | 61 | 63 |
| `mutants` (30 killed rows) | 620 | 4,079 |
| `test-path`, `test-ratercv` | 48 | 208 |
| `test-top` (47 cases) | 208 | 1,403 |
| elab | 233 | 931 |

Lint, test and elaboration alone take about 15 minutes of that, against an
aim of ten. The CPU seconds add to about 8,000, so a two-core run cannot take
less than about 67 minutes.

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on every file list with a `// top:` line, and Verilator's lint warnings (style off) on every testbench and bound checker with the file set and parameters of each bench build; waivers are in `rtl/lint_waivers.vlt` and `dv/lint_waivers.vlt`, each with its reason |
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
| engine against the model on 2,000 random frames (seed 1), after the last engine change (the `fsl_pe` pipeline and the CRC row table in a RAM) | 2,012 of 2,012 jobs equal | equal | `make test-dec-frames` |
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
| fsl_sched, UE (6,208 flops in the record merge) | 116,660 | 18,496 | 25 | 435 | 51 min | `make synth-job` |
| fsl_sched, gNB | 115,884 | 18,695 | 25 | 564 | 50 min | `make synth-job` |
| fsl_ratercv, UE | 41,835 | 6,125 | 0 | 618 | 3 min | `make synth-job` |
| fsl_ratercv, gNB, with the coded-bit deinterleaver | 29,473 | 2,746 | 34 | 537 | 4 min | `make synth-job` |
| fsl_enc_front | 92,033 | 10,159 | 9 | 776 | | `make synth-enc` |
| fsl_enc_back | 56,744 | 3,695 | 0 | 984 | | `make synth-enc` |

The engines on the current RTL, with the stage RAM controls registered per
bank, were run two at a time on the shared machine (load average 6 to 32 on
eight cores over the runs). Every slack is before placement, and the worst
path of each run is also its worst flop-to-flop path:

| run | cells | flops | macros | worst setup slack (ps) | worst hold slack (ps) | worst path | wall time | measured by |
|---|---|---|---|---|---|---|---|---|
| `dec_n512_l8`, fsl_dec, N 512, L = 8, downlink | 736,868 | 85,929 | 35 | 591 | 5.9 | `u_seq` stage register to a node register of `u_pe`, 30 cells | 132 min | `make synth-dec` |
| `dec_n1024_l8_up`, fsl_dec, N 1024, L = 8, uplink | 719,155 | 71,622 | 139 | 595 | 5.9 | `u_seq` stage register to a node register of `u_pe`, 32 cells | 137 min | `make synth-dec` |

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
- The engine missed the clock in its last runs before the `fsl_pe`
  pipeline: by 1,044 ps at N = 512 in `fsl_pe` (node load, operand load,
  pointer-row update, stage registers and metric update), and by 3,607 ps at
  N = 1024 on the chip enables of the 96 macros of the eight stage banks,
  which the sequencer decoded from its stage register and drove through two
  nets of about 100 loads (`make synth-dec`). `fsl_pe` was then pipelined
  (registered read selects and write stage, node registers, a second decode
  start cycle that added one cycle to T_core), and the UE engine met the
  clock with 550 ps of setup slack. Since then every stage bank has its own
  chip enable, write enable and address registers, loaded from a decode of
  the next cycle's instruction and step, so no register drives more than the
  twelve macros of one bank and no RAM access moved, and the engine
  registers its schedule and leaf-map writes, which removes its -2.2 ps hold
  path from an input port into a RAM macro (architecture, Scheduler and
  timing, and Memories). Both engines now meet the clock (591 ps at
  N = 512, 595 ps at N = 1024, hold 5.9 ps, see the synthesis table). At
  N = 1024 the stage banks' chip enables start at their own registers and
  have 1,717 ps of setup slack, and their addresses 1,834 ps (a separate sta
  query on the run's netlist, not a make target). Neither
  top has a finished run of `make synth` on this RTL (runs `top_ue1` and
  `top_gnb1`).
- The UE engine is 736,868 cells with 85,929 flops at N = 512
  (`make synth-dec`), far past the flow's size for a whole-unit layout, and
  its synthesis took 132 minutes on a loaded machine. Of the 6,700 flops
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
- `.ci/run` as a whole has not been timed on two cores. Its steps were, one
  after another on a clean clone (see Build and test), and took
  92 minutes on a loaded machine, before the construction bench stopped at
  its first failure in mutant runs. Lint, test and elaboration take about
  15 minutes on eight cores, against the aim of ten.
- Testbench lint leaves Verilator's style warnings off (declaration
  initializers, blocking assignments in clocked bench processes, several
  checkers in one file, unread fields of watched buses). The RTL is linted
  with them on.
- In RAW mode (directed engine tests only) the payload output carries the
  first 192 information bits, so a RAW test with more than 192 information
  bits cannot compare the rest.
