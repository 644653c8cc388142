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
 slot_time, symbol_strobe ──► fsl_sched, fsl_regs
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

Not built yet (see the known issues): the encoder `fsl_enc` (`m_axis_enc` is
held idle and the encode ring issues no reads).

## Layout

| folder | contents |
|---|---|
| `rtl/` | RTL, the include file `fsl_defs.vh`, one `.f` file list per build (`fsl_ue.f`, `fsl_gnb.f`) and per unit group |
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

It runs every lint, test and elaboration target one by one and ends with a
`N passed, N failed` line. `bash .ci/run` installs the Python packages into
`build/ci/venv` and then runs `make ci`.

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on every file list with a `// top:` line; waivers are in `rtl/lint_waivers.vlt`, each with its reason |
| `make test` | model tests (`test-model`, `test-scl`), unit benches (`test-common`, `test-construct`, `test-path`, `test-ratercv`), the engine bench on every `dec_*` case (`test-dec`) and the top-level bench on every `top_*` case (`test-top`), all with assertions on and fixed seeds |
| `make elab` | Yosys elaboration of every build: fails on a latch, a combinational loop, or an undriven or multiply driven net |
| `make cases`, `make top-cases` | regenerate the committed vectors from the model |
| `make sweep` | sweep every legal configuration through the model's schedule (schedule length, T_core, T_out) |
| `make test-dec-frames` | the engine against the model on a batch of 2,000 random frames (outside CI) |
| `make fer` | fixed-point model against the floating-point reference, 20,000 frames a point (outside CI, several CPU-hours) |
| `make mutants` | re-runs every killed row of `dv/mutants.tsv` (deliberate one-line test bugs, each planted only in a copy of the tree) and fails if one now survives, or if a row is neither killed, proved equivalent nor waived. It does not re-run the proofs: m008, m016, m018 and m027 were proved with eqy (`scripts/mutants.py --eqy ID`), and m004, m006, m026 and m034 by a SymbiYosys miter from reset at default parameters (`scripts/mutants.py --miter ID`, one to two minutes each, described in the test plan) |
| `make formal` | SymbiYosys proofs at list sizes 2 and 4: the selector keeps the L smallest, lazy-copy safety at N = 32, and completion on the predicted cycle; all unbounded by k-induction (outside CI for now, about 5 minutes with `-j4`) |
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

Synthesis and static timing on ASAP7 at the slow corner (RVT), 2,083 ps
clock, before placement and without wires, so these slacks are optimistic:

| unit | cells | flops | macros | worst setup slack (ps) | measured by |
|---|---|---|---|---|---|
| fsl_construct, DEC_N_MAX 512 | 30,738 | 4,308 | 0 | 1,149 | `make synth-construct` |
| fsl_construct, DEC_N_MAX 1024 | 37,890 | 5,696 | 0 | 1,167 | `make synth-construct` |
| fsl_path, L = 8 | 15,228 | 659 | 0 | 643 | `make synth-path` |
| fsl_crc, L = 8, downlink | 153,343 | 10,793 | 0 | 885 | `make synth-crc` |
| fsl_crc, L = 8, uplink | 156,262 | 10,838 | 0 | 640 | `make synth-crc` |
| fsl_regs | 4,558 | 438 | 0 | 889 | `make synth-job` |
| fsl_dma | 11,285 | 2,466 | 7 | 1,014 | `make synth-job` |
| fsl_llr_buf | 4,243 | 221 | 24 | 726 | `make synth-job` |
| fsl_sched, UE | 92,609 | 15,045 | 25 | 497 | `make synth-job` |
| fsl_ratercv, UE | 41,835 | 6,125 | 0 | 618 | `make synth-job` |
| fsl_ratercv, gNB | 20,128 | 1,906 | 2 | 588 | `make synth-job` |
| fsl_enc_front | 92,033 | 10,159 | 9 | 776 | `make synth-enc` |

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

- The encoder `fsl_enc` is not built. `m_axis_enc` is held idle and the
  encode ring issues no descriptor reads, so the nine `top_enc_*` cases of
  `make test-top` fail. They are listed in `dv/tests/known_failures.txt`,
  which `make test-top` reports without failing. The specification states no
  closed-form encode interval yet, so `top_enc_rate_32` has nothing to check
  its measurement against.
- The eight `top_gnb_*` cases of `make test-top` (a `build gnb` line in
  `cfg.txt`) need the bench built for the gNB build (`+define+TB_GNB` with
  `rtl/fsl_gnb.f`), which the make rule does not build yet, so they fail on
  the UE bench. Built by hand, that bench runs all eight to PASS.
- The `fsl_ratercv, gNB` synthesis figure was measured before the coded-bit
  deinterleaver was added and has not been run again.
- The FER target (within 0.25 dB of the floating-point list decoder at FER
  1e-2) has not been measured at 20,000 frames a point. Only short smoke runs
  of `make fer` have been made.
- The scheduler's own `fsl_construct` is built for N = 1024 in both builds, so
  the UE build carries a larger construction unit than it needs.
- Coverage and the formal target are not yet part of CI. Synthesis of the engine `fsl_dec` and of the whole top level
  has not completed (`make synth-dec`, `make synth-top`), so the datapath of
  the engine, the paths it is most likely to miss (the node-load cycle with
  its stage mux, crossbar and sums, and the one-cycle combine) and the full
  block are untimed. The unit figures above have no wires.
- `fsl_crc` is large (about 154,000 cells at L = 8), mostly the eight random
  row reads of each fold beat and the c-register writes. `fsl_sched` carries a
  full construction unit. Both need a smaller design before layout.
- `fsl_dma` shows a small negative hold slack (an input port straight into a
  register-file macro) before clock tree synthesis, which hold repair in
  layout is expected to fix.
- Only `fsl_path` at list size 4 has been taken through layout, with the
  OpenROAD flow on `syn/config.mk` and `syn/fsl.sdc`. There is no `make pnr`
  target yet, and every other unit is past the flow's size for a whole-unit
  layout or has not been tried. `make synth` fails until the engine and top
  runs finish.
- The lazy-copy proof in `make formal` cuts the SRAM stage banks, which do
  not exist at N = 32. The ownership shadow in the engine bench's checkers
  covers them in simulation only.
- In RAW mode (directed engine tests only) the payload output carries the
  first 192 information bits, so a RAW test with more than 192 information
  bits cannot compare the rest.
