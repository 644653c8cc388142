Measured results
================

Each figure below names the make target that measured it.

Test flow
---------

``make ci`` runs six steps: lint, test, elab, coverage, formal and mutants.
They run in four groups, one after another, and the steps of a group run at
the same time (``CI_GROUPS``). The formal step runs beside the test step,
whose targets leave cores idle while they verilate a bench or finish their
last runs. The lint and elaboration steps then run side by side, because
nearly all of their jobs are single-threaded. The coverage step follows, and
the mutants step runs last and alone, because the wall-clock time-out of a row
includes the build of its bench. The lint and elaboration steps run their
targets ``JOBS`` at a time with one PASS or FAIL line per file list top line
and per bench. In the test step, ``test-top`` and ``test-dec`` each run
beside the other test targets, which run one after another, so that the bench
builds running at once stay within memory. One failure does not hide the
rest. The coverage step merges the coverage data that the test runs wrote
(see Coverage below). The formal step runs ``make formal-ci``, ``JOBS`` proofs
at a time, and the mutants step runs ``make mutants``, whose rows build their
own benches without coverage (``COVERAGE=0``). Within each step the longest
jobs start first: ``test-top`` and ``test-dec``, the top-level lint and
elaboration runs, the longest proofs, and in ``test-top`` the cases with the
highest cycle limit. Every step and test target writes its own log to
``build/ci/logs``, which ``make ci`` prints once the step has ended, with the
wall time and CPU seconds of the step or target, the job count and the load
average. Because steps overlap, their wall times add up to more than the run.
``make ci`` ends with its own wall time and CPU seconds and a
``N passed, N failed`` line over the six steps. ``bash .ci/run`` installs the
Python packages of ``dv/model/requirements.txt`` into ``build/ci/venv`` and
then runs ``make ci``.

The test targets use every core (``JOBS``, which defaults to the count from
``nproc``). Each bench is built once per configuration. The benches that a target
needs are verilated at the same time, and their C++ is compiled by one make
with ``JOBS`` jobs, at ``-O1`` (``BENCH_CXX_OPT``), which takes about half the
compile time of Verilator's default ``-Os`` and simulates as fast. The cases and
seeds then run ``JOBS`` at a time, each with its own log. ``test-top`` builds one
bench per build and counter width, as named by the ``build`` and ``cycle_w`` lines
of each case's ``cfg.txt`` (and, for a case of a reduced build, one per engine
count, ``n_max`` and ``list_size``), and reports the cases listed in
``dv/tests/known_failures.txt`` (one line and reason each) without failing.
Every top-level case runs with ``+verilator+rand+reset+2`` and
``+verilator+seed+<seed>``, where ``<seed>`` is the ``seed`` line of its
``cfg.txt``, so every flop and memory word without an initial value starts
from a random value drawn from that seed, as in the unit benches. A case
whose ``cfg.txt`` has no ``seed`` line or gives seed 0, which Verilator takes
as a request to pick a seed of its own, fails. ``make gates-top`` and the
``mutant-top`` rows of ``make mutants`` run their cases in the same way.
Every top-level case stops at its own cycle limit, the model's last event in
each phase plus an eighth and 10,000 cycles (see ``dv/testplan_top.rst``), so a
case that waits for a record that never comes fails within a few tens of
thousands of cycles.
``test-dec`` splits the cases of each engine build into chunks of about equal
decode cycles that run back to back, and the first chunk of each build also
runs the reset tests. ``make mutants`` runs every killed row of
``dv/mutants.tsv`` against the single case or seed that kills it. The rows that
name one make target share one copy of the tree, in which each row's fault
sits behind a switch that the copy reads from a file at time zero, so each
bench is built once for all of its rows, at the tests' own ``-O1``. The copy
must first pass each row's test with every fault off. A row whose test fails
then is reported, never counted as killed. A row whose line cannot be put
behind a switch (one inside a function that a parameter calls) gets a copy
of its own. ``JOBS`` make targets run at a time. The target fails on a killed
row that survives and on any row that is neither killed, proved equivalent
nor waived.

Outside CI, and not as a make target, and before the edge registers of the
block's inputs were added, seeded cases of
``python scripts/gen_top_random.py --stress --build <build> --seed <seed> --out build/<folder>``
were run one by one on the ``make test-top`` bench binaries, with the bound
checkers: 51 UE cases (seeds 31001 to 31078), 47 UE cases with the 16-bit
counter (32002 to 32074) and 107 gNB cases (33001 to 33142), 106 of them with
a tick's descriptors held into a burst of ``LATE`` refusals. Every case passed,
and so did 39 of the UE and 16-bit cases again with the record writes slowed
further (write ready and valid at 5 to 11 % and write latency of 60 to 200
cycles, which the model does not use). The 102 seeds in those ranges that the
generator rejected, because an outcome depended on timing that the bench does
not fix or an encode job fell in the held window, were not run.

Coverage
--------

Every simulation bench is built with Verilator's line coverage and its
cover-property counts (``--coverage-line --coverage-user``), and
``dv/coverage.vlt`` leaves the testbenches and checkers out of line coverage.
Each run of ``make test`` writes its own data file next to its log, so the
coverage figures come from the test runs themselves and nothing is simulated
twice. ``make coverage`` only merges the files with
``verilator_coverage --write`` into ``build/coverage/merged.dat`` and reports
from the merged file (``scripts/coverage.py``, with the report written to
``build/coverage/report.txt``):

- per RTL file, its lines (each source line that a line or branch point
  spans, hit when a point on it was hit) and its branches (each arm of an
  ``if``, a ``case`` and a conditional operator that Verilator counts, merged over
  instances, parameter sets and benches);
- per build, the sums of those counts over the files of ``rtl/fsl_ue.f`` and of
  ``rtl/fsl_gnb.f``. The unit, engine and top-level benches of both builds all
  feed one merged file, so a point counts as hit for a build when any bench
  hit it, and a file that both builds list has the same figure in each;
- the count of every cover property in ``dv/sva``, found by its file and line.

The target fails when either build is below 90% of its lines or of its
branches, when a cover property is never hit or is missing from the data,
when the data file of an expected run is missing (a run that did not end, or
a test target that was not run), when a line of the merged file does not
parse, and when an exclusion has no reason or matches no point. Exclusions
are listed in ``dv/coverage_waivers.txt``, one a line with the file, the line
range and the reason. Verilator gives no line point to a continuous assignment
without a conditional operator, so those are outside both figures. ``COVERAGE=0``
builds the benches without instrumentation, and ``make coverage`` then fails
on the missing data.

The instrumentation was timed on benches built with and without it, on a
machine shared with other builds (load average 23 to 32 on eight cores), in
CPU seconds. The engine bench of ``make test-dec`` (``v512_l8_u0``) took
3.75 s instead of 2.07 s for its 30 cases back to back, and 2.18 s instead of
1.44 s for a chunk of eight cases with the reset tests. The construction bench
of ``make test-construct`` (``n512``) took 57 s instead of 38 s to build and
1.59 s instead of 1.36 s to run its cases. Most of the test step is bench
compilation, so the build cost dominates. ``test-dec``
took 1,405 CPU seconds (1,753 s wall) with ``JOBS`` = 3 on that machine.

In the last CI run of the present code (four cores, see CI run time), each
build (73 files) had 4,415 of 4,417 lines and 2,105 of 2,108 branches
after the exclusions, and every cover point of the test plans was hit. The
files below 100% are ``fsl_regs.v`` (line 443), ``fsl_regs_ring.v`` (one
branch) and ``fsl_sched_parse.v`` (line 89, the body of a constant
function).
``make coverage`` reports a cover point listed in
``dv/tests/known_failures.txt`` (a line that starts with ``cover``) without
failing, as ``make test-top`` does for a listed case.

``dv/coverage_waivers.txt`` lists nine exclusions, each with its reason. Six
hold code that cannot run after elaboration: the default arms of the two
address cases of ``fsl_rel_rom.v``, which list every address, the default arm
of the state register of ``fsl_construct.v``, whose unused codes are never
written, and the constant functions of ``fsl_enc_crc.v``, ``fsl_enc_rows.v`` and
``fsl_ratercv_rows.v``, which only localparams call. The other three are
branches that no case reaches. The sequencer's branch for a
schedule that starts with ``END`` and the clamp of ``f`` for a magnitude of 128
in ``fsl_pe_path.v`` cannot be reached by any code, because the root always emits
an instruction ahead of ``END`` and every engine LLR lies in [-127, +127].
The bound checkers assert both in every engine and top-level case
(``a_first_not_end``, ``a_operand_range`` and ``a_channel_range``). The two
branches stay in the RTL, so that a corrupted first schedule word still
ends in read-out and done and an upset LLR of -128 still gives a legal
``f``. The third is the ``default`` arm of the state register of
``fsl_sched_latency.v``, which returns to idle.

CI run time
-----------

A clean clone ran ``bash .ci/run`` with an empty home directory on two cores
(``taskset -c 6,7``, so ``JOBS`` = 2), while layout runs used four of the
machine's other cores and a gate-level run the remaining two (one-minute load
averages of 6 to 18 over the whole machine). Every step passed. The steps, as
``make ci`` printed them (formal beside test, lint beside elab, then coverage
and mutants):

.. list-table::
   :header-rows: 1

   * - step
     - wall (s)
     - CPU (s)
   * - formal
     - 1,613
     - 979
   * - test
     - 2,136
     - 3,280
   * - of which ``test-top`` (120 cases)
     - 2,136
     - 2,007
   * - of which ``test-dec``
     - 1,414
     - 764
   * - lint
     - 249
     - 225
   * - elab
     - 365
     - 487
   * - coverage
     - 2
     - 2
   * - mutants
     - 495
     - 939
   * - ``make ci`` in all
     - 2,998
     - 5,915
   * - ``.ci/run`` in all
     - 3,010 (50.2 minutes)
     -

The run was of the tree before the top-level bench gained its per-cycle
checks of ``irq`` and of unrequested responses and ``make test-common`` its
packed instance of 70 x 200 bits. It meets the aim of 75 minutes on two cores
and the limit of 100. The
released tree, with those checks, then passed ``.ci/run`` on four cores
(``taskset -c 0,1,6,7``) beside a layout run in 1,541 s (25.7 minutes), with
5,945 CPU s over ``make ci``, so the added checks cost about 30 CPU s. The present code passed ``.ci/run`` from a clean clone with an empty home
directory on four cores (``taskset -c 0-3``, ``JOBS`` = 4) in 1,380 s for
``make ci`` (23 minutes), with 5,382 CPU s, while a layout run and the
gate-level build used the other cores. It has not been run on two or eight
idle cores, where the aims are 75 and 20 minutes. The last eight-core run, of code with six fewer top-level cases and
with the steps and the test targets one after another, took 26.1 minutes
beside a layout run, the tops' synthesis and ``make gates``.

Reference model
---------------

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
decoder (``dv/model/fslmodel/floatscl.py``) at L = 8. It decides bit by bit on
floating-point LLRs with LLR-based path metrics, merges no nodes, prunes on no
CRC bit and at the end takes the smallest-metric path whose CRC holds (and,
for DCI, whose RNTI is listed). It runs with the exact f
(2 atanh(tanh(a/2) tanh(b/2)) in log-sum form, with the exact metric penalty
ln(1 + exp(-(1 - 2u)L))) or with min-sum f and the penalty abs(L) for a decision
against the sign. The target is judged against the exact form, the usual
floating-point form of the list decoder, and the min-sum form shows how much
of the gap is quantization alone. py3gpp 0.6.0 has no list decoder. Its
``nrPolarDecode`` takes a list size but ignores it and runs min-sum SC decoding
at N = 2^nmax (512 or 1,024) without CRC, parity-check bits or the
pre-freezing of puncturing and shortening. ``dv/model/tests/test_batch.py`` runs
it against the project's decoder at L = 1 with min-sum f on 40 frames each of
the DCI and UCI configurations below at their operating points, and every
decided bit of c is equal, including the frames that SC decodes wrongly. At
L = 1 with min-sum f the project's decoder is py3gpp's decoder, and at L = 8
it adds the CRC-aided list, which is why it stands in for the list decoder
that the target names. The nearest served package with a 5G list decoder,
sionna, installs here but pulls several gigabytes of machine-learning wheels,
and its 5G encoder has no parity-check bits, no 24 leading ones and no RNTI
mask, so it cannot serve as the reference for these codes.

``make fer`` runs the frame-batched forms of the three decoders and of the link
(``dv/model/fslmodel/batch.py``), vectorized over frames and paths.
``test_batch.py`` first checks them against the scalar models on every
configuration: the fixed-point form bit for bit (status, payload, metric,
RNTI index and winning slot) on 300 frames at the operating point, 1.5 dB
below it and of pure noise, the floating-point forms in their decisions on 60
frames, and the link's coded bits and channel buffers against the scalar
encoder and rate recovery. The scalar model stays the reference of every
engine test.

Decoder, scheduler and encoder
------------------------------

.. list-table::
   :header-rows: 1

   * - figure
     - value
     - target
     - measured by
   * - UE blind search, 48 candidates at N = 512 with shared CCEs and PDCCH scrambling, first start tick to last completion
     - 28,046 cycles
     - 72,000
     - ``make test-top`` (cases ``top_blind_search_48`` and ``top_enc_stall_blind_search``, the second with ``m_axis_enc`` held throughout)
   * - gNB back-to-back UCI decodes, 20 at N = 1024 with K up to 200, longest interval between consecutive completions with the record channel unstalled
     - 1,676 cycles
     - 3,000
     - ``make test-top`` (case ``top_gnb_back_to_back``)
   * - predicted minus observed completion, every decode of every top-level case in both builds
     - 0 cycles
     - 0
     - ``make test-top``
   * - jobs on schedule behind a job whose descriptor memory answered late: gNB strobes 100 cycles apart with job 0's read 11 cycles later, UE search of 48 with descriptor 3's read 20 and 100 cycles later
     - same outcome and ``OBSERVED`` as with every descriptor on time, with 1, 1 and 4 jobs ``LATE``
     - same, at most ceil(x / 28) - 1 jobs late behind one x cycles late (interface specification, Late jobs)
     - ``make test-top`` (cases ``top_late_reserve_gnb_pair_*`` and ``top_late_drain_48_ue_*``)
   * - engine done cycle, payload, status and metric against the model, every ``dec_*`` case in five builds
     - exact
     - exact
     - ``make test-dec``
   * - engine against the model on 2,000 frames of the three frame error rate configurations at their operating points (DCI -3.0 dB, UCI -4.75 dB, short UCI -1.5 dB, seed 1), on the present RTL: 1,985 found with the sent payload, 1 found with a wrong payload, 2 not found with a path that passed its CRC bits but matched no RNTI, 12 not found with every path failed, and the bench's four reset tests
     - 2,004 of 2,004 equal
     - equal
     - ``make test-dec-frames``
   * - engine against the model on 2,000 random frames (seed 1), on the present RTL
     - 2,012 of 2,012 jobs equal
     - equal
     - ``make test-dec-random``
   * - encoder streams against the model at the top level: DCI at every aggregation level, BCH, UCI with CRC6, PC bits and CRC11 across repetition, puncturing and shortening, loopback through the decoder
     - exact
     - exact
     - ``make test-top`` (``top_enc_*``, and ``top_gnb_enc_*`` in the gNB build)
   * - encoder interval, first beats of DCI jobs k and k + 2 over 32 back-to-back jobs of a run of 36 on one tick (A = 40, E = 216, N = 256), every pair checked
     - 9 cycles at most, 8.97 on average
     - 2I = max(2W, W + 5, 2B, 2R) = 9 (interface specification, Encode timing)
     - ``make test-top`` (case ``top_enc_rate_32``)
   * - encoder interval as above over 36 jobs of a run of 40 at N = 64 (A = 12, E = 60), where the read data channel's 2R is the largest term
     - 8 cycles at most, 6.97 on average
     - 2I = 8
     - ``make test-top`` (case ``top_enc_rate_n64``)
   * - encoder interval in back-to-back runs of one configuration with descriptors queued, unit bench
     - 20 of 20 pairs equal to the encoder's own pace max(2W, W + 5, 2B)
     - equal
     - ``make test-enc`` (``tb_enc``)
   * - encoder start offset of a job waiting for its tick at an idle encoder
     - 2 cycles
     - 
     - ``make test-enc`` (``tb_enc``)
   * - decode time T_core + T_out, DCI A = 136 (K = 160), N = 512
     - 1,354 cycles
     - 
     - ``make sweep``
   * - longest schedule over every legal configuration
     - 370 words (store 384)
     - 
     - ``make sweep``, and ``make test-construct`` on the RTL for the longest configurations
   * - fixed-point L = 8 against the floating-point CA-SCL decoder at L = 8 with exact f, Es/N0 gap at FER 1e-2 (DCI, UCI, short UCI, see Frame error rate)
     - 0.015, 0.095, 0.003 dB
     - 0.25 dB
     - ``make fer`` (seed 1)
   * - the same against min-sum f
     - -0.003, 0.051, 0.002 dB
     - 0.25 dB
     - ``make fer`` (seed 1)

Frame error rate
----------------

``make fer`` (seed 1, ``FER_SEED``) runs 20,000 frames at every
point of ``dv/tests/cases/fer_points.txt`` through the fixed-point model at
L = 8 and the floating-point CA-SCL decoder at L = 8 with exact f and with
min-sum f, on QPSK over AWGN. Es/N0 is per QPSK symbol. The fixed-point model
sees the 6-bit demapper output (nominal +-1 scaled to +-8) after the engine's
rate recovery, and the floating-point decoders see exact LLRs. A frame is in
error unless it is found with the sent payload and RNTI. The crossing of
FER 1e-2 is interpolated in log10(FER) between the two measured points on
either side of it, 0.25 dB apart. The run fails when the operating point of a
configuration in the points file, where ``make test-dec-frames`` draws its
frames, is not the point nearest FER 1e-2 of the fixed-point model. Two runs
gave the same counts. The second, with the operating point check, took 2,269 s
on four processes after the batched decoders' tests, while the machine's load
average was about 22 on eight cores.

.. list-table::
   :header-rows: 1

   * - configuration
     - code
     - engine build
   * - DCI
     - A = 136, CRC24 with RNTI mask (K = 160), E = 864 (aggregation level 8), N = 512, repetition, PDCCH scrambling
     - UE, N = 512
   * - UCI
     - A = 189, CRC11 (K = 200), E = 1,500, N = 1,024, repetition, coded-bit interleaver, no PC bits at this K
     - gNB, N = 1,024
   * - short UCI
     - A = 12, CRC6 and three PC bits (K = 18), E = 70, N = 64, repetition, coded-bit interleaver
     - gNB, N = 1,024

.. list-table::
   :header-rows: 1

   * - configuration
     - Es/N0 (dB)
     - frames
     - errors fixed
     - errors exact f
     - errors min-sum f
     - FER fixed
     - FER exact f
     - FER min-sum f
   * - DCI
     - -3.50
     - 20,000
     - 1,252
     - 1,118
     - 1,233
     - 6.26e-2
     - 5.59e-2
     - 6.17e-2
   * - DCI
     - -3.25
     - 20,000
     - 568
     - 484
     - 554
     - 2.84e-2
     - 2.42e-2
     - 2.77e-2
   * - DCI
     - -3.00
     - 20,000
     - 215
     - 203
     - 218
     - 1.07e-2
     - 1.01e-2
     - 1.09e-2
   * - DCI
     - -2.75
     - 20,000
     - 81
     - 68
     - 79
     - 4.05e-3
     - 3.40e-3
     - 3.95e-3
   * - DCI
     - -2.50
     - 20,000
     - 18
     - 17
     - 18
     - 9.00e-4
     - 8.50e-4
     - 9.00e-4
   * - UCI
     - -5.25
     - 20,000
     - 1,413
     - 976
     - 1,135
     - 7.07e-2
     - 4.88e-2
     - 5.68e-2
   * - UCI
     - -5.00
     - 20,000
     - 560
     - 381
     - 448
     - 2.80e-2
     - 1.91e-2
     - 2.24e-2
   * - UCI
     - -4.75
     - 20,000
     - 196
     - 130
     - 159
     - 9.80e-3
     - 6.50e-3
     - 7.95e-3
   * - UCI
     - -4.50
     - 20,000
     - 54
     - 30
     - 37
     - 2.70e-3
     - 1.50e-3
     - 1.85e-3
   * - UCI
     - -4.25
     - 20,000
     - 16
     - 4
     - 8
     - 8.00e-4
     - 2.00e-4
     - 4.00e-4
   * - short UCI
     - -2.00
     - 20,000
     - 522
     - 506
     - 503
     - 2.61e-2
     - 2.53e-2
     - 2.51e-2
   * - short UCI
     - -1.75
     - 20,000
     - 377
     - 370
     - 372
     - 1.88e-2
     - 1.85e-2
     - 1.86e-2
   * - short UCI
     - -1.50
     - 20,000
     - 220
     - 219
     - 218
     - 1.10e-2
     - 1.09e-2
     - 1.09e-2
   * - short UCI
     - -1.25
     - 20,000
     - 123
     - 121
     - 125
     - 6.15e-3
     - 6.05e-3
     - 6.25e-3
   * - short UCI
     - -1.00
     - 20,000
     - 94
     - 93
     - 96
     - 4.70e-3
     - 4.65e-3
     - 4.80e-3
   * - short UCI
     - -0.75
     - 20,000
     - 45
     - 49
     - 45
     - 2.25e-3
     - 2.45e-3
     - 2.25e-3
   * - short UCI
     - -0.50
     - 20,000
     - 35
     - 31
     - 32
     - 1.75e-3
     - 1.55e-3
     - 1.60e-3

.. list-table::
   :header-rows: 1

   * - configuration
     - FER 1e-2 at, fixed
     - exact f
     - min-sum f
     - gap against exact f
     - gap against min-sum f
     - target
     - measured by
   * - DCI
     - -2.981 dB
     - -2.997 dB
     - -2.979 dB
     - 0.015 dB
     - -0.003 dB
     - 0.25 dB
     - ``make fer`` (seed 1)
   * - UCI
     - -4.755 dB
     - -4.850 dB
     - -4.805 dB
     - 0.095 dB
     - 0.051 dB
     - 0.25 dB
     - ``make fer`` (seed 1)
   * - short UCI
     - -1.459 dB
     - -1.462 dB
     - -1.461 dB
     - 0.003 dB
     - 0.002 dB
     - 0.25 dB
     - ``make fer`` (seed 1)

Every configuration meets the target against both forms. With about 200
errors at the points next to each crossing, one standard deviation of the
FER there is about 7 %, which moves a crossing by 0.02 to 0.03 dB, so the
small negative gap of DCI against min-sum f is within the noise of the run.
The short code's curve falls more slowly than the others, for all three
decoders alike.

Formal verification
-------------------

``make formal-ci`` is the fifth step of ``make ci``. It runs every
unbounded proof and the covers that fit the CI budget, ``JOBS`` runs at a time,
and ``make formal`` adds the deeper runs. Each run prints one line with its
result, mode, engine, depth or deepest cover step, and its wall and CPU
seconds (user plus system of SymbiYosys and its solvers), and the target
fails on any run that does not end in PASS or whose status cannot be read. A
bound of D checks steps 0 to D - 1. The CI rows below are from one
``make formal-ci`` run with ``JOBS`` = 4 (a prove task with two engines runs them
side by side) on the shared machine while layout runs and simulations used
its other cores (load average 3 to 12 on eight cores), so the wall times are
longer than on an idle machine. All 28 runs passed, and the target took
835 s wall and 1,710 CPU seconds in all. In the CI run of the present code
(see CI run time) the formal step passed all 28 runs in 273 s wall with
``JOBS`` = 8. The rows marked outside CI are from single runs on the same
machine, some of them stopped before they ended.

.. list-table::
   :header-rows: 1

   * - run
     - what it shows
     - result
     - mode, engine and depth
     - wall (s)
     - CPU (s)
   * - ``fsl_path-l2``
     - the selector keeps the L smallest metrics, L = 2
     - PASS
     - k-induction, smtbmc bitwuzla: unbounded, base case to depth 6, induction from step 2
     - 13
     - 7
   * - ``fsl_path-l4``
     - the same at L = 4
     - PASS
     - k-induction, smtbmc bitwuzla: unbounded, base case to depth 6, induction from step 2
     - 136
     - 67
   * - ``fsl_path-cover_l2``
     - covers of the selector at L = 2
     - PASS
     - cover, smtbmc bitwuzla: 4 covers reached, deepest at step 7 (bound 12)
     - 5
     - 3
   * - ``fsl_path-cover_l4``
     - covers of the selector at L = 4
     - PASS
     - cover, smtbmc bitwuzla: 4 covers reached, deepest at step 10 (bound 12)
     - 27
     - 14
   * - ``fsl_lazy-l2``
     - no path reads a lazy-copy slot that another path has overwritten, N = 32, L = 2
     - PASS
     - k-induction, smtbmc yices: unbounded, base case to depth 10, induction from step 6
     - 128
     - 65
   * - ``fsl_lazy-l4``
     - the same at L = 4
     - PASS
     - k-induction, smtbmc yices: unbounded, base case to depth 10, induction from step 6
     - 253
     - 119
   * - ``fsl_lazy-cover_l2``
     - covers of the lazy copy at L = 2
     - PASS
     - cover, smtbmc yices: 2 covers reached, deepest at step 19 (bound 24)
     - 184
     - 89
   * - ``fsl_dec_seq-prove``
     - the engine sequencer finishes exactly T_core + T_out after its decode start, N = 8 to 32
     - PASS
     - k-induction, smtbmc yices: unbounded, base case to depth 8, induction from step 6
     - 41
     - 20
   * - ``fsl_dec_seq-prove_all_n``
     - the same at N = 8 to 1,024
     - PASS
     - k-induction, smtbmc yices: unbounded, base case to depth 8, induction from step 6
     - 55
     - 26
   * - ``fsl_dec_seq-cover``
     - covers of the sequencer
     - PASS
     - cover, smtbmc yices: 3 covers reached, deepest at step 41 (bound 60)
     - 47
     - 20
   * - ``fsl_ring_room-prove``
     - completion-slot accounting of ``fsl_regs`` with every firmware write allowed
     - PASS
     - k-induction, smtbmc yices: unbounded, base case to depth 6, induction from step 3
     - 125
     - 51
   * - ``fsl_ring_room-cover``
     - a ring filled by written and reserved records, a resize of the idle ring
     - PASS
     - cover, btor btormc: 2 covers reached, deepest at step 8 (bound 20)
     - 4
     - 2
   * - ``fsl_ring-bmc``
     - the ring path and the fetch contract, encode ring idle: two decode descriptors
     - PASS
     - bmc, abc bmc3: bounded to depth 17, steps 0 to 16
     - 56
     - 24
   * - ``fsl_ring-cover_fetch``
     - the second decode descriptor delivered
     - PASS
     - cover, btor btormc: 1 covers reached, deepest at step 16 (bound 24)
     - 29
     - 13
   * - ``fsl_ring_enc-bmc``
     - the same with both submission rings and the encoder stand-in: two descriptors of each ring
     - PASS
     - bmc, abc bmc3: bounded to depth 17, steps 0 to 16
     - 139
     - 59
   * - ``fsl_ring_enc-cover_fetch``
     - the second decode and the second encode descriptor delivered
     - PASS
     - cover, btor btormc: 2 covers reached, deepest at step 16 (bound 24)
     - 44
     - 18
   * - ``fsl_ring_cpl-bmc``
     - the completion side under the fetch contract: two records written
     - PASS
     - bmc, abc bmc3: bounded to depth 16, steps 0 to 15
     - 31
     - 12
   * - ``fsl_ring_cpl-cover``
     - covers of the completion side (second record written at step 15)
     - PASS
     - cover, btor btormc: 5 covers reached, deepest at step 20 (bound 24)
     - 53
     - 22
   * - ``fsl_ring_cpl-prove``
     - the completion side under the fetch contract, decode records: order, each once with its kind, slot, room, credit return and CPL_BUSY
     - PASS
     - k-induction and pdr side by side, smtbmc bitwuzla + abc pdr: unbounded, induction from step 0
     - 100
     - 66
   * - ``fsl_ring_cpl-prove_enc``
     - the same with decode and encode records, encoder stand-in of one record per job (``ENC_RULE`` = 0)
     - PASS
     - k-induction and pdr side by side, smtbmc bitwuzla + abc pdr: unbounded, induction from step 0
     - 134
     - 86
   * - ``fsl_ring_cpl-cover_enc``
     - covers of that harness: two decode and two encode records written (fourth first beat at step 27)
     - PASS
     - cover, btor btormc: 9 covers reached, deepest at step 28 (bound 30)
     - 99
     - 60
   * - ``fsl_ring_cpl-prove_enc_rule``
     - the encode order rule with the class stand-in (``ENC_RULE`` = 1), with the checks of ``fsl_ring_cpl-prove_enc``
     - PASS
     - k-induction and pdr side by side, smtbmc bitwuzla + abc pdr: unbounded, induction from step 0
     - 161
     - 133
   * - ``fsl_ring_cpl-cover_enc_rule``
     - covers with the class stand-in: a later job's record passing the marked job's at step 17, two decode and two encode records written at step 27
     - PASS
     - cover, btor btormc: 10 covers reached, deepest at step 28 (bound 30)
     - 163
     - 138
   * - ``fsl_sched-bmc.d12``
     - the whole scheduler: record checks and the decision's contract, bounded
     - PASS
     - bmc, smtbmc yices: bounded to depth 12, steps 0 to 11
     - 121
     - 97
   * - ``fsl_sched_issue-prove``
     - load-start queue and trackers under the decision's contract, reservations included: the tracked job's record on its committed cycle, once, in engine order
     - PASS
     - k-induction and pdr side by side, smtbmc bitwuzla + abc pdr: unbounded, induction from step 1
     - 68
     - 54
   * - ``fsl_sched_issue-cover``
     - a reservation leaving the queue, a cancelled record, one and two records of each engine, a tracked job pushed after a reservation
     - PASS
     - cover, btor btormc: 5 covers reached, deepest at step 21 (bound 24)
     - 139
     - 139
   * - ``fsl_sched_decide-cover``
     - a reservation, an admission after a reservation, two admissions of each engine, at C_SCH = 6
     - PASS
     - cover, btor btormc: 3 covers reached, deepest at step 25 (bound 26)
     - 30
     - 30
   * - ``fsl_sched_decide-prove``
     - the decision's commit contract on every admission and reservation, at the shipped C_SCH of 32: what ``fsl_sched_issue-prove`` assumes
     - PASS
     - k-induction, smtbmc bitwuzla: unbounded, base case to depth 2, induction from step 0
     - 260
     - 260
   * - ``fsl_sched_decide-prove_short`` (outside CI)
     - the same at C_SCH = 6, the value of its cover
     - PASS
     - k-induction and pdr side by side, smtbmc bitwuzla + abc pdr: unbounded, induction from step 0
     - 364
     - 625
   * - ``fsl_sched_decide-cover_full`` (outside CI)
     - a push into a load-start queue that holds a job, at C_SCH = 6
     - not finished: no trace through bound 21, stopped after about 8 minutes
     - cover, btor btormc, bound 30
     - over 480
     - 
   * - ``fsl_sched_issue-prove_four`` (outside CI)
     - the launch-and-tracker properties at a load-start queue of four entries
     - not finished: stopped in its induction after 555 s, with bitwuzla alone, before the harness pushed reservations, and not run since
     - k-induction, smtbmc bitwuzla, depth 3
     - over 555
     - 
   * - ``fsl_sched-contract`` (outside CI)
     - the decision's contract with four jobs since reset and no record path, bounded
     - not finished: steps 0 to 16 passed in 235 s, stopped in step 17 after about 750 s
     - bmc, abc bmc3, depth 24
     - over 750
     - 
   * - ``fsl_sched-contract_cover`` (outside CI)
     - two commits to each engine
     - FAIL: not reached within the bound
     - cover, btor btormc, bound 24
     - 406
     - 
   * - ``fsl_sched-prove``, ``-cover``, ``-cover_two`` (outside CI)
     - the whole scheduler, unbounded, and its record covers
     - not run on the committed harness. On the 64-entry queue the induction failed on unreachable states and the covers did not finish (see the known issues of the README).
     - k-induction and pdr side by side, and smtbmc yices covers
     - 
     - 
   * - ``fsl_ring_cpl-bmc_enc_rule`` (outside CI)
     - the completion side with the class stand-in, bounded (an encode record written second, ``c_encode_second``, is reached at step 19)
     - PASS
     - bmc, abc bmc3: bounded to depth 16, steps 0 to 15
     - 20
     - 19
   * - ``fsl_ring-prove``, ``fsl_ring_enc-prove``, ``-cover``, ``fsl_sched_issue-bmc`` (outside CI)
     - the remaining ring and launch-and-tracker runs
     - not run on the committed harnesses
     - 
     - 
     - 

The ring is checked in two harnesses that meet at the descriptor fetch. Both
include ``dv/formal/fsl_ring_records.svh``, which holds what they share: the
job-layer and encoder stand-ins, the record merge, the register master, the
memory's write channel, and the completion-side checks with their induction
invariants.
``dv/formal/fsl_ring_formal.sv`` keeps ``fsl_regs``, the whole of ``fsl_dma`` and
the scheduler's record merge, with the job layer replaced by a stand-in that
gives each popped job one record. It checks that descriptors of each ring
leave in ring order from the consumer index, never one whose read failed,
that at most eight reads are outstanding, that records reach memory in
production order at consecutive slots, and the fetch unit's contract with
the completion side: a read reserves a completion slot only when the credits
allow, for one ring at a time and never on two cycles in a row, and each read
in flight retires once, as a delivered descriptor or as a discard.
``dv/formal/fsl_ring_cpl_formal.sv`` keeps ``fsl_regs``, the record merge and
``fsl_dma_record``, takes that contract as its assumption in place of the
fetch unit, and checks the completion side: records written in production
order, each once and with the kind and class they were made with, at
consecutive slots from the producer index, never over a record that firmware
has not consumed, the result credit of each write response returned to its
record's ring, CPL_BUSY while a read or a record is open, and the encode
order rule.

Both harnesses cut the result queue from 128 to 16 entries (the smallest
depth built as RAM and output buffer like the shipped queue, through
``fsl_dma``'s ``RESULT_DEPTH``) and the rings to four entries (two for the
encode ring), and every firmware write to the ring registers is allowed.
Every record field other than tag, kind, engine and status is tied to zero.
The tag counts records modulo 16, which is enough because the completion
ring's four slots hold at most four records between the merge and their
write response. Instead of a job number in the record, the harness keeps by
production number whether a record is the marked encode job's or a later
job's. Each
SymbiYosys script maps the memories to flip-flops and runs ``opt -full``
before the proof, which folds every stored record bit that is only ever
written with zero into a constant. This takes the payload and cycle fields
out of the model (the encode completion harness falls from about 16,800 to
1,200 flip-flop bits). Yosys then takes such a bit to be zero before its
first write as well. A record read from a stage before that stage is written
would still fail the tag check, because the tag's low four bits are written
with changing values and are never folded. As a check on the folding, two
faults were planted in copies of the RTL and run once in the encode proof's
harness. Records of one cycle sharing one merge place fail ``a_record_order``
at step 18 of a bounded run (and the induction fails), and a decode result
credit returned for an encode record fails ``a_credit_return``. A class
stand-in that lets a record pass an earlier job's record of the same class
fails ``a_enc_rule`` at step 18.

The encoder stand-in has two forms. With ``ENC_RULE`` = 1 it gives each popped
job a class (refusal, ``BUS_ERROR``, ``DONE``) and a slot of four, and lets a
record pass an earlier job's record only where the specification's order
allows. The harness checks the order rule on a freely marked job. The slots
keep their age order as a matrix of bits and flag the jobs popped after the
marked one, so no job is numbered. With ``ENC_RULE`` = 0 the stand-in gives
each popped job one record of any class at any later time, like the decode
job layer. Every sequence of records that the class stand-in can make is
also one that this form can make, so the proof of lossless and ordered
(``fsl_ring_cpl-prove_enc``) uses it, and ``fsl_ring_cpl-prove_enc_rule``
proves the order rule with the class stand-in. The prove tasks run
k-induction at depth 3 with bitwuzla beside ``abc pdr``, and the k-induction
engine finished first in every passing run. The bounded runs leave out the
induction invariants (``INVARIANTS`` = 0) and use the ``abc bmc3`` engine.

The scheduler is checked in two harnesses that meet at the commit of a job.
``dv/formal/fsl_sched_formal.sv`` keeps the whole of ``fsl_sched`` with the
latency unit and the engines replaced by stand-ins, at a job queue and a
load-start queue of 16 entries (``fsl_sched``'s ``QUEUE_DEPTH``, the smallest
depth at which the load-start queue keeps its RAM form). Each engine stand-in
takes its job's figures at load start and finishes exactly T_core + T_out
after its decode start, which is what ``fsl_dec_seq-prove`` proves of the
engine's sequencer. T_core of each of four configuration classes is a free
constant chosen in reset, and T_rr is held to at least 2 cycles (the
shortest T_rr of a legal job is 45 cycles), because a job's tracker entry is
written on the cycle after its load start. Jobs are UCI descriptors at
N = 32 with CRC6, at most two without a record (``MAX_JOBS``), with symbol strobes on free cycles
carrying the cycle count, and the cycle counter is narrowed to 16 bits
(``CYCLE_W``). The scheduler has no list-size parameter and T_core is free, so
one run serves L = 2 and L = 4. The harness checks that every engine record
carries OBSERVED equal to PREDICTED and to the stand-in's done cycle counted
from the tick, that ``TIMING`` never rises, that no engine is started while it
decodes, that each record belongs to a job without one (a refusal to a job
never issued, an engine record to a job issued to that engine), that records
per engine leave in issue order and that each job is issued once. It also
asserts the decision's contract on every commit: a load start at least one
cycle out and after the previous commit's, rate recovery for at least two
cycles, decode for exactly the stand-in's time, and, while the engine's
previous job has no record, a load only after that job's decode start and a
decode only after its done cycle.

``dv/formal/fsl_sched_issue_formal.sv`` keeps the load-start queue and both
engine trackers with the same engine stand-ins and takes commits under that
contract as its assumption, together with the reservations of jobs refused
``LATE``, each of which enters the load-start queue with a load start up to 72
cycles back and leaves it without starting anything. It follows one tracked
job, chosen freely at its commit. The job's record comes on its committed
done cycle with OBSERVED equal to PREDICTED and to that cycle from its tick,
it comes once and from its engine, and no record of a later job on that
engine comes first. As the
choice is free, this holds for every job. The k-induction closes with
invariants on the queue entries, the push register, each tracker's decoding
and loaded job and the tracked job's place, which bound the load starts
since each tracker entry's own by the cycles that entry has left. It runs with an 8-bit cycle counter
(stamps within a window of 32 cycles, engine times below 32 cycles) and a
load-start queue of two entries, which matches the whole-scheduler harness's
two jobs without a record but is built as registers rather than in the
shipped RAM form, so the RAM form of the load-start queue is checked only by
``fsl_sched-bmc.d12`` and the unit and top-level tests. The proof at a queue
of four entries (``fsl_sched_issue-prove_four``) is in ``make formal`` and has
not finished.

``dv/formal/fsl_sched_decide_formal.sv`` keeps the decision: ``fsl_sched_admit``
with its late unit and free-time stamps, and ``fsl_sched_timer``, with a 16-bit
cycle counter (the narrowest at which the admission unit's 16-bit durations
fit). The head of the job queue is a free input, read whenever the harness
allows it. On every admission and every reservation the harness proves the
contract that ``fsl_sched_issue_formal`` assumes: pushes at least four cycles
apart and into a load-start queue with room, load starts in push order while
the previous one has not passed, an admission's load start 1 to 31 cycles
out and a reservation's at most 72 cycles back, rate recovery for at least
two cycles, the decode start after it, the done cycle exactly T_exec after
the decode start, and, on an engine whose last admitted job has not reached
its done cycle, a load start after that job's decode start and a decode
start after its done cycle. Its k-induction closes at depth 2 with
invariants on the timer and the kept strobes, on each free-time stamp with
its busy and held flags, on the schedule term, on the head in the decision
registers (decided within a bounded number of cycles of its read) and on
each of the three decision stages. ``fsl_sched_decide-prove`` runs it at the
shipped C_SCH of 32 in CI, with k-induction alone because ``abc pdr`` beside it
never finished first, and ``fsl_sched_decide-prove_short`` at C_SCH = 6, the
value of its cover, since at 32 the fourth admission from reset needs more
than 100 steps. The decision's inputs are restricted as follows:

.. list-table::
   :header-rows: 1

   * - restriction
     - what asserts it
   * - T_rr of at least 2 cycles, T_load at least T_rr, T_sum equal to T_load + T_exec
     - no proof. ``fsl_sched_latency`` forms T_load as the largest of T_rr, T_crc and T_cons and T_sum as T_load + T_exec, and the whole-scheduler harness replaces it by a stand-in.
   * - the engine time of the contract is the head's T_exec, which the launch harness takes as its stand-in engine's T_core + T_out
     - ``fsl_dec_seq-prove`` shows that the engine takes T_core + T_out. That the latency unit's T_exec equals it is checked only by the unit and top-level tests (``make test``).
   * - every duration and the budget below 16 cycles
     - none, a size restriction that keeps the contract within the launch harness's 32-cycle window (the shortest T_rr of a legal job is 45 cycles)
   * - strobes at most 16 cycles apart with consecutive ``slot_time`` values, and START within five strobes of the next one
     - none, a restriction of the timer's input (the port requires increasing ``slot_time`` only)
   * - a head read only while the load-start queue has room for it and for the decision in flight
     - none (see the known issues of the README)

The launch harness runs with an 8-bit counter, so the two proofs meet in the
differences of the contract's stamps, all below 32 cycles, rather than bit
for bit, and the premises of its order assumptions (jobs of the engine
without a record, a load start not yet fired) equal the decision harness's
time-based ones, because in the launch harness every waiting load start is
ahead of the counter (``a_queue``) and each record comes on its committed done
cycle (``a_on_time``). A reservation whose load start has passed leaves on the
cycle after its push, and the four-cycle spacing keeps the next push after
that.

What each bounded depth covers, from the covers of the same harness: the
second decode descriptor leaves the fetch unit at step 16 at the earliest
(``c_two_delivered``), and in the encode harness the second decode descriptor
at step 13 and the second encode descriptor at step 16, so ``fsl_ring-bmc``
and ``fsl_ring_enc-bmc`` at depth 17 check the fetch-side properties on two
descriptors of each ring and the record order on at most one record. In the
completion harness the second record's first beat is written at step 15
(``c_refusal_and_engine``) and its write response comes at step 19
(``c_record_written``), so ``fsl_ring_cpl-bmc`` at depth 16 checks the order,
slot and room of the first two records. The completion-side properties need
no depth, because ``fsl_ring_cpl-prove``, ``fsl_ring_cpl-prove_enc`` and
``fsl_ring_cpl-prove_enc_rule`` cover every step. The cover of the encode
proof's harness shows two records of each kind written. The fourth record's
first beat is written at step 27 (``c_two_each_first``), and a write response
follows at step 28 with both counts at two (``c_two_each_written``). With the
class stand-in (``fsl_ring_cpl-cover_enc_rule``) a later job's record passes
the marked job's at step 17 (``c_enc_overtake``), and the same two covers are
reached at steps 27 and 28. ``fsl_sched-bmc.d12`` covers the intake, queueing
and figures of up to two jobs and the first decision (step 8 at the
earliest), so it checks the decision's contract on the first commit at most
and no engine record.
``fsl_sched_issue-cover`` shows a reservation leaving the load-start queue at
step 2, a cancelled record at step 11, one record of each engine and the
record of a tracked job pushed after a reservation at step 14, and two
records of each engine at step 21 under the contract, and
``fsl_sched_issue-prove`` covers every step by k-induction.
``fsl_sched_decide-cover`` shows a reservation at step 6, an admission after a
reservation at step 10 and two admissions of each engine at step 25. No
trace of the decision harness has pushed a job while the load-start queue
holds another (``fsl_sched_decide-cover_full``, stopped at bound 21). The
budget below 16 cycles probably makes that unreachable, because every stamp
then lies at most 14 cycles after its job's decision while the next job read
after a commit is decided at least 6 cycles after the one before, so the
harness does not exercise the room check at its boundary.

Each property has a concurrent twin in ``dv/sva/``, run in every top-level
case: ``fsl_top_ring_chk``, ``fsl_dma_fetch_chk``, ``fsl_dma_record_state_chk`` and
``fsl_regs_slots_chk`` for the ring, ``fsl_top_completion_chk`` for OBSERVED and
PREDICTED, and ``fsl_sched_order_chk`` for the per-engine issue order, the
open-job accounting (every record closes an open job, every job is issued
once, and the open decode jobs equal the jobs held in the queue, the
decision, the load-start queue, the trackers and the merge) and the
decision's contract on every admission. The contract's terms for
reservations have no twin.

Mutants
-------

``dv/mutants.tsv`` holds 39 one-line faults across 15 units. Each row's
status is one of the following:

.. list-table::
   :header-rows: 1

   * - status
     - rows
     - shown by
   * - killed
     - 30
     - ``make mutants``, which passed in the CI run above
   * - equivalent
     - 4
     - eqy (``m008``, ``m016``, ``m018``, ``m027``)
   * - equivalent, a changed reset value
     - 4
     - a SymbiYosys miter from reset (``m004``, ``m006``, ``m026``, ``m034``)
   * - waived
     - 1
     - ``m017``, whose reset value is never read (the reason is in its row)

Synthesis and static timing
---------------------------

Synthesis and static timing on ASAP7 at the slow corner (RVT), 2,083 ps
clock, before placement and without wires, so these slacks are optimistic.
``make synth`` maps the engine with its hierarchy kept and builds each top from
the netlists of its engine, scheduler, rate recovery and construction units,
one part run per parameter set of a module, which sta links and times as one
design. Wall time is yosys plus sta on the shared build machine, given for the
runs made with the current flow. The runs of ``fsl_crc``, ``fsl_sched``,
``fsl_dma``, the gNB rate recovery and the construction unit at DEC_N_MAX 1024
were made while the machine carried a load average of 15 to 28 on eight
cores, and the ``fsl_llr_buf`` run at about 7, so their wall times are longer
than on an idle machine. The runs of the table are of the RTL before the
per-path F and G strobe registers of the engine, the registered start test and
the credit hold of the scheduler and the input stage of the occasion buffer,
and were not made again on the present RTL, except those of fsl_regs,
fsl_llr_buf, fsl_enc_back_stream and fsl_sched, which were made
again after the edge registers were added, that of fsl_dma, made again after
its issue logic took the read error of the retire cycle, and that of the gNB rate recovery,
made again with two builds and a layout run sharing the machine after its
coded-bit deinterleaving store moved to register files:

.. list-table::
   :header-rows: 1

   * - unit
     - cells
     - flops
     - macros
     - worst setup slack (ps)
     - wall time
     - measured by
   * - fsl_construct, DEC_N_MAX 512
     - 30,733
     - 4,308
     - 0
     - 1,170
     - 2 min
     - ``make synth-construct``
   * - fsl_construct, DEC_N_MAX 1024
     - 38,097
     - 5,696
     - 0
     - 1,188
     - 3 min
     - ``make synth-construct``
   * - fsl_path, L = 8
     - 15,228
     - 659
     - 0
     - 643
     - 
     - ``make synth-path``
   * - fsl_crc, L = 8, downlink
     - 59,278
     - 6,681
     - 3
     - 726
     - 15 min
     - ``make synth-crc``
   * - fsl_crc, L = 8, uplink
     - 60,933
     - 6,726
     - 3
     - 576
     - 14 min
     - ``make synth-crc``
   * - fsl_regs, with the register slave's holding registers
     - 5,468
     - 598
     - 0
     - 1,038
     - under 1 min
     - ``make synth-job``
   * - fsl_dma, with the encode ring and the memory port registers
     - 14,734
     - 3,346
     - 7
     - 1,002
     - 1 min
     - ``build/synth/dma/summary.txt`` (a run of ``make synth-job``)
   * - fsl_llr_buf, with the stream's edge register
     - 4,712
     - 445
     - 24
     - 861
     - under 1 min
     - ``make synth-job``
   * - fsl_sched, UE
     - 124,298
     - 19,078
     - 25
     - 488
     - 5 min
     - ``make synth-job`` (as a part of ``make synth-top``)
   * - fsl_sched, gNB
     - 122,660
     - 19,275
     - 25
     - 448
     - 5 min
     - ``make synth-job`` (as a part of ``make synth-top``)
   * - fsl_ratercv, UE
     - 41,835
     - 6,125
     - 0
     - 618
     - 3 min
     - ``make synth-job``
   * - fsl_ratercv, gNB, with the coded-bit deinterleaver
     - 31,470
     - 2,778
     - 18
     - 647
     - 9 min
     - ``make synth-job`` (run ``ratercv_n1024``)
   * - fsl_enc_front
     - 92,033
     - 10,159
     - 9
     - 776
     - 
     - ``make synth-enc``
   * - fsl_enc_back, whole
     - 56,405
     - 3,695
     - 0
     - 981
     - 5 min
     - ``make build/synth/enc_back/summary.txt`` (a run of ``make synth-enc``)
   * - fsl_enc_cache_store, SLOTS 8, SLOT_W 3, USERS_W 2
     - 4,862
     - 796
     - 9
     - 799
     - under 2 min
     - ``make build/synth/enc_cache_store/summary.txt`` (a run of ``make synth-enc``)
   * - fsl_enc_back_fill
     - 7,990
     - 1,066
     - 0
     - 931
     - under 2 min
     - ``make build/synth/enc_back_fill/summary.txt`` (a run of ``make synth-enc``)
   * - fsl_enc_back_select
     - 9,134
     - 1,066
     - 0
     - 980
     - under 2 min
     - ``make build/synth/enc_back_select/summary.txt`` (a run of ``make synth-enc``)
   * - fsl_enc_back_uci
     - 8,917
     - 1,431
     - 0
     - 797
     - under 2 min
     - ``make build/synth/enc_back_uci/summary.txt`` (a run of ``make synth-enc``)
   * - fsl_enc_back_uci_read
     - 32,861
     - 16
     - 0
     - 945
     - under 2 min
     - ``make build/synth/enc_back_uci_read/summary.txt`` (a run of ``make synth-enc``)
   * - fsl_enc_back_stream, with the output slice
     - 1,034
     - 201
     - 0
     - 1,122
     - under 1 min
     - ``make build/synth/enc_back_stream/summary.txt`` (a run of ``make synth-enc``)

The unit runs that were added for layout are of the current RTL. Each took
about a minute or less:

.. list-table::
   :header-rows: 1

   * - run
     - cells
     - flops
     - macros
     - worst setup slack (ps)
     - measured by
   * - ``dec_seq_n512_l8``, fsl_dec_seq of a UE engine
     - 1,640
     - 212
     - 0
     - 373
     - ``make synth-dec``
   * - ``dec_chbuf_n256``, fsl_dec_chbuf at DEC_N_MAX 256, with the clamp of its read data
     - 25,964
     - 6,145
     - 0
     - 1,141
     - ``make synth-dec``
   * - ``sched_timer``, fsl_sched_timer
     - 2,126
     - 552
     - 0
     - 1,094
     - ``make synth-job``
   * - ``sched_engine``, fsl_sched_engine
     - 3,811
     - 606
     - 0
     - 741
     - ``make synth-job``
   * - ``sched_record_d8``, fsl_sched_record at DEPTH 8
     - 30,174
     - 3,528
     - 0
     - 1,091
     - ``make synth-job``

The worst setup path of ``dec_seq_n512_l8`` runs from the ``n_log`` input to
the ``fold_next`` output through 18 cells, so it carries both port delays.

The full-size runs below are of the present RTL. One ``make -j4 synth-top``
in a clone of the tree built every part of both tops (the engines,
schedulers, rate-recovery and construction parts, up to four at a time,
while two layout runs and the top-level test shared the machine), then
linked and timed each top, and the two engine summaries were timed from the
same part netlists. Each top's sta also finds, for every input port, the
worst setup path that starts at it and counts its cells (``input_depth.txt``
in the run's folder), and ``make synth-top`` fails when one has more than
four (``SYNTH_INPUT_DEPTH_MAX``). Every slack is before placement:

.. list-table::
   :header-rows: 1

   * - run
     - cells
     - flops
     - macros
     - worst setup slack (ps)
     - worst hold slack (ps)
     - worst path
     - deepest input port
     - wall time
     - measured by
   * - ``dec_n512_l8``, fsl_dec, N 512, L = 8, downlink
     - 846,141
     - 85,785
     - 35
     - 729.8
     - 5.9
     - a beat register of the CRC table's scan to the write data of a row macro, 25 cells
     - 
     - 35 min
     - ``make synth-dec``
   * - ``dec_n1024_l8_up``, fsl_dec, N 1024, L = 8, uplink
     - 801,335
     - 71,380
     - 139
     - 788.5
     - 5.9
     - an order register of the selector to a metric register of ``u_sel``, 27 cells
     - 
     - 41 min
     - ``make synth-dec``
   * - ``top_ue1``, fsl_top, two engines at N 512, L = 8, and the encoder
     - 2,125,383
     - 229,716
     - 135
     - 238.8
     - 5.9
     - the encoder's timer strobe register to a record entry of the scheduler's merge, 41 cells
     - 4 cells, ``s_axis_llr_tvalid`` and ``m_axis_enc_tready``
     - 25 min for the link and sta, after its parts
     - ``make synth-top``
   * - ``top_gnb1``, fsl_top, one engine at N 1024, L = 8, uplink, and the encoder
     - 1,198,291
     - 123,448
     - 222
     - 453.7
     - 5.9
     - the encoder's timer strobe register to a record entry of the scheduler's merge, 34 cells
     - 4 cells, ``s_axis_llr_tvalid`` and ``m_axis_enc_tready``
     - 18 min for the link and sta, after its parts
     - ``make synth-top``

The worst path of both tops now starts at a flop. The only path from an input
port to an output port is ``rst`` through the mask of each valid and ready
port, three cells in the UE top.

Gate level
----------

``make gates`` checks the synthesized netlist of a reduced UE build with one
engine, ``DEC_N_MAX`` 128 and list size 2. The scheduler, encoder, rate
recovery, DMA, registers and occasion buffer are those of the shipped UE
build. The full UE top is 2.1 million cells (``make synth-top``), too large
to simulate here. N = 128 is the smallest code of a DCI (AL1, E = 108), so no
smaller build can run a decode with its record next to an encode with its
stream. The top-level bench and the model both take the reduced build, and
the case ``top_gates_loopback`` also runs in ``make test-top`` on the RTL,
which builds a fourth bench for it.

``make synth-gates`` builds the netlist with ``syn/synth.tcl`` in the way that
``make synth`` builds a top. Five parts are mapped flat by their own runs (the
scheduler, the encoder, the engine, rate recovery and the construction unit
of the engine), and a top run maps the rest with the parts as black boxes.
The fakeram macros stay black boxes in the netlist. At simulation they bind
to the project's own models in ``dv/gates/fsl_macro_models.v``, which lose the
read word on a cycle without a chip enable, as the macros do. The platform's
``verilog`` folder has fakeram models too, but their write ORs the new word
into the old one, and its register-file models have the single-port pins, so
they are not used. The cell models are the platform's own, read where they
lie: the combinational cells in both simulators, the flow's UDP-free flop
models with one added flop (``DFFHQx4``, in
``dv/gates/fsl_asap7_dff_models.v``) in Verilator, and the PDK's UDP flops,
which start at X, in Icarus. Both simulations run at zero delay with the
timing checks off.

Verilator builds each mapped part from its own netlist into a library
(``--lib-create``), and the bench's top run takes the libraries' wrappers with
the top netlist. Verilator's ``--hierarchical`` mode parses every netlist in
every block run, and one flat run of the whole netlist did not finish in 37
CPU minutes. A part's library is built again only when its netlist changes.

The netlist below is of the present RTL, made by one ``make gates`` from a
clean clone with ``JOBS`` = 2, while a layout run and the tops' synthesis
shared the machine:

.. list-table::
   :header-rows: 1

   * - netlist part
     - cells
     - flops
     - macros
     - yosys wall time (s)
     - Verilator library build (s)
   * - ``fsl_sched``, one engine, ``DEC_N_MAX`` 128
     - 108,734
     - 16,831
     - 25
     - 196
     - 134
   * - ``fsl_enc``
     - 180,467
     - 19,799
     - 9
     - 368
     - 286
   * - ``fsl_dec``, N 128, L = 2
     - 146,316
     - 19,178
     - 27
     - 388
     - 208
   * - ``fsl_ratercv``, one engine, ``DEC_N_MAX`` 128
     - 25,809
     - 3,040
     - 0
     - 52
     - 32
   * - ``fsl_construct``, ``DEC_N_MAX`` 128
     - 25,164
     - 3,262
     - 0
     - 48
     - 33
   * - ``fsl_top`` with the parts as black boxes
     - 24,714
     - 4,423
     - 31
     - 30
     - 46 (the bench)
   * - whole netlist
     - 511,204
     - 66,533
     - 92
     - 
     - 

The macros of this build are ``fakeram7_256x32``, ``fakeram_64x20``,
``fakeregfile_32x46``, ``fakeregfile_64x64`` and ``fakeregfile_128x64``, so
only those five of the eighteen macro models were simulated.

.. list-table::
   :header-rows: 1

   * - check
     - what was run
     - result
     - wall time (s)
   * - ``make gates-top``
     - ``tb_top`` with ``+define+TB_GATES`` in Verilator on the netlist, case ``top_gates_loopback`` (one DCI encode with its stream and record, one decode with its record, expected values from the model), from the random initial state of the case's seed (52)
     - pass, 8,001 cycles as on the RTL
     - 36 for the case
   * - ``make gates-x``
     - ``dv/gates/tb_gates_x.v`` in Icarus (``iverilog -g2012``): every input driven, every flop and macro word at X, reset held 16 cycles, then 600 cycles with symbol strobes and one ``ID`` read. ``s_axil`` ready and valid, ``m_axi`` valid and ready, ``m_axis_enc_tvalid``, ``s_axis_llr_tready`` and ``irq`` must be 0 or 1 on every cycle after reset, and the read must return 0x4653_0100
     - pass, 13 control outputs known in each of 600 cycles
     - 212 for the whole step

The whole ``make gates`` took 2,117 s. On the present RTL, with the case run from its random initial state, it passed again in 681 s after ``make synth-gates`` (JOBS = 6): 10 s for the case, 8,001 cycles as on the RTL, and 141 s for ``gates-x``. It was run again, on two cores beside
other builds, after the top-level bench gained its per-cycle checks of
``irq`` and of unrequested bus responses. It passed again, in about 1,700 s,
with 63 s for the case and 291 s for ``gates-x``. The case compares the decode record
and the encoded stream, and it fails on the netlist when either expected
value has one bit changed (a copy of the case, run by hand on an earlier
netlist and not committed: record word 8 and stream beat 0 each reported as
one error).

``gates-x`` also runs the harness a second time with ``+inject_x``, which drives
``s_axil_arvalid`` to X for one cycle after reset, and fails unless that run
reports an unknown output. On the present netlist it reports
``s_axil_arready`` unknown in cycle 22. Once, in a copy of the tree that was
not committed, the reset of ``read_response_reg`` in ``fsl_regs`` was removed
and the top run synthesized again. ``gates-x`` then failed with
``s_axil_rvalid`` and ``s_axil_arready`` unknown in cycle 0 after reset.

Place and route
---------------

``make pnr`` takes unit builds through the stock OpenROAD flow on ASAP7 at
480 MHz (``FLOW_HOME``), every run from the one configuration ``syn/config.mk``,
which picks the unit and its parameters by ``FSL_UNIT``, and the one SDC
``syn/fsl.sdc``. The runs named by ``PNR_RUNS`` go one after another, each with
``PNR_CORES`` (3) threads and its own work folder ``build/pnr/<run>``. No step
of the flow is replaced. ``syn/pnr_final.tcl`` runs after the flow's final
report and only writes figures. Setup and hold are checked at the slow (WC)
and the fast (BC) corner, on the parasitics that the flow extracts from the
routed design.

The SDC times every port as if a flop of a neighbouring block, on the same
clock tree, launched or captured it. Inputs have 20 ps (minimum) and 400 ps
(maximum) of delay and outputs -20 ps and 400 ps, counted from the clock pin
of one of the unit's own flops (``-reference_pin``) rather than from the
ideal clock edge. Before clock tree synthesis that pin sees the ideal edge.
After it, the pin sees the tree's insertion delay at each corner, so the
neighbour's clock arrives with the unit's own and a port path needs no hold
buffer that a flop-to-flop path would not. The SDC has no timing exception.
The insertion delay of each run's tree is in the table below. In those runs
it was 78 to 358 ps at WC and 48 to 218 ps at BC, read with
``report_clock_latency`` at the end of the flow. Hold repair stays within the
flow's own budget of 20 % of the instances.

After the flow's final report, ``syn/pnr_final.tcl`` writes the worst setup and
hold slack of each corner with their start and end points, the insertion
delay of the clock tree at each corner, the number of hold buffers (the
resizer names them ``hold*``) and the number of signal nets with two or more
pins and no wire. ``scripts/pnr_report.py`` reads that report, the final
metrics, the router's DRC report (checked against the router log's count) and
the run's wall time, and writes one row per run to ``build/pnr/report.md``. It
fails on a missing report or figure and on a line it cannot parse, and ``make
pnr`` fails on any run with an unrouted net, a DRC violation or a negative
slack.

Units up to 40,000 cells are laid out whole. The larger ones are laid out at
reduced sizes or as their sub-units. The cells before placement come from
``make synth`` where the synthesis table above has the run, and otherwise from
the same rule with the run given on the command line (for example
``make build/synth/q_crc_l2/summary.txt SYNTH_RUN_q_crc_l2="fsl_dec fsl_crc LIST_SIZE=2 DEC_UPLINK=0"``):

.. list-table::
   :header-rows: 1

   * - run
     - module and parameters
     - cells before placement
     - part of the block
   * - ``sched_parse``
     - fsl_sched_parse
     - 848
     - descriptor parser of fsl_sched
   * - ``enc_back_stream``
     - fsl_enc_back_stream
     - 1,034
     - stream stage of fsl_enc_back
   * - ``regs``
     - fsl_regs, ENGINES 2, DEC_N_MAX 512
     - 5,468
     - whole unit
   * - ``llr_buf``
     - fsl_llr_buf, 24 macros
     - 4,712
     - whole unit
   * - ``enc_cache_store``
     - fsl_enc_cache_store, SLOTS 8, SLOT_W 3, USERS_W 2, 9 macros
     - 4,862
     - leaf-map cache of fsl_enc_front without its fsl_construct
   * - ``pe_cross_n32_l2``
     - fsl_pe_cross, LIST_SIZE 2, DEC_N_MAX 32
     - 5,172
     - cross-path logic of fsl_pe at reduced list size and N
   * - ``sched_queue``
     - fsl_sched_queue, 18 macros
     - 908
     - job queue of fsl_sched
   * - ``dec_seq_n512_l8``
     - fsl_dec_seq, SCH_AW 9, SRAM_AW 3, BANKS 8, LM_AW 6, CH_WORD_AW 2
     - 1,640
     - sequencer of a UE engine
   * - ``sched_timer``
     - fsl_sched_timer, CYCLE_W 32, N_STROBE 4, C_SCH 32
     - 2,126
     - cycle counter and strobe times of fsl_sched
   * - ``sched_engine``
     - fsl_sched_engine, CYCLE_W 32
     - 3,811
     - one engine tracker of fsl_sched
   * - ``enc_back_fill``
     - fsl_enc_back_fill
     - 7,990
     - fill register and sub-block interleaver of fsl_enc_back
   * - ``enc_crc``
     - fsl_enc_crc
     - 8,176
     - CRC attachment of fsl_enc_front
   * - ``enc_back_uci``
     - fsl_enc_back_uci
     - 8,917
     - coded-bit interleaver control and packer of fsl_enc_back
   * - ``enc_back_select``
     - fsl_enc_back_select
     - 9,134
     - bit selection of fsl_enc_back
   * - ``sched_admit``
     - fsl_sched_admit, ENGINES 2, ENGINE_W 1, CYCLE_W 32
     - 10,838
     - admission of fsl_sched
   * - ``sched_launch``
     - fsl_sched_launch, ENGINES 2, ENGINE_W 1, CYCLE_W 32, 7 macros
     - 13,174
     - load-start queue and launch of fsl_sched
   * - ``dma``
     - fsl_dma, ENCODER 1, 7 macros
     - 14,734
     - whole unit
   * - ``enc_xform``
     - fsl_enc_xform
     - 13,744
     - butterfly of fsl_enc_front
   * - ``pe_node``
     - fsl_pe_node
     - 14,642
     - node registers and reductions of one path of fsl_pe
   * - ``path_l8``
     - fsl_path, LIST_SIZE 8
     - 15,228
     - whole unit
   * - ``dec_chbuf_n256``
     - fsl_dec_chbuf, DEC_N_MAX 256, CH_AW 4, WORD_AW 1
     - 25,964
     - channel buffer of an engine at reduced N
   * - ``enc_rows``
     - fsl_enc_rows, SLOTS 8, SLOT_W 3
     - 25,825
     - row store of fsl_enc_front
   * - ``ratercv_n1024``
     - fsl_ratercv, ENGINES 1, DEC_N_MAX 1024, DEC_UPLINK 1, ENGINE_W 1, CH_AW 6, 18 macros
     - 31,470
     - whole unit, gNB build
   * - ``sched_record_d8``
     - fsl_sched_record, ENGINES 2, ENC_SOURCES 3, DEPTH 8
     - 30,174
     - record merge of fsl_sched at reduced depth
   * - ``construct_n512``
     - fsl_construct, DEC_N_MAX 512, SCH_DEPTH 384
     - 30,733
     - whole unit, UE engines
   * - ``ratercv_n256``
     - fsl_ratercv, ENGINES 2, DEC_N_MAX 256, ENGINE_W 1, CH_AW 4
     - 30,861
     - UE build at reduced N
   * - ``enc_back_uci_read``
     - fsl_enc_back_uci_read
     - 32,861
     - coded-bit interleaver lanes of fsl_enc_back
   * - ``crc_l2``
     - fsl_crc, LIST_SIZE 2, DEC_UPLINK 0, 3 macros
     - 33,376
     - reduced list size
   * - ``pe_path_n1024``
     - fsl_pe_path, DEC_N_MAX 1024, SRAM_AW 4, 12 macros
     - 34,717
     - one path of fsl_pe, gNB engine
   * - ``psum_l8_n64``
     - fsl_psum, LIST_SIZE 8, DEC_N_MAX 64
     - 35,359
     - reduced N
   * - ``sched_latency_n256``
     - fsl_sched_latency, DEC_N_MAX 256
     - 37,394
     - latency unit of fsl_sched at reduced N
   * - ``construct_n1024``
     - fsl_construct, DEC_N_MAX 1024, SCH_DEPTH 384
     - 38,097
     - whole unit, gNB engine and encoder
   * - ``crc_l4``
     - fsl_crc, LIST_SIZE 4, DEC_UPLINK 0, 3 macros
     - 39,499
     - reduced list size

The runs below ran to the end on the present RTL, configuration and SDC.
Some were started before the last changes to those files: the SDC's timing of
a unit without a flop, runs and comments added to ``syn/config.mk``, and the
branch of ``fsl_ram_sp_packed`` for a wide memory. None of those
changes alters the constraints or the netlist of a run that was started
before it. The ``dma`` and ``dec_chbuf_n256`` runs were made again after the
fetch unit's issue logic took the failed read of the retire cycle and the
channel buffer clamped its read data, and no other run contains either
module.
Slacks are in ps, at the end of the flow on extracted parasitics. The clock
tree columns give the smallest and the largest insertion delay of the tree's
sinks at each corner.

.. list-table::
   :header-rows: 1

   * - run
     - cells
     - macros
     - utilisation
     - WC setup (ps)
     - WC hold (ps)
     - BC setup (ps)
     - BC hold (ps)
     - hold buffers
     - WC clock tree (ps)
     - BC clock tree (ps)
     - DRC
     - unrouted
     - wall time
   * - ``construct_n1024``
     - 37,615
     - 0
     - 41 %
     - 528.7
     - 62.3
     - 1316.0
     - 29.2
     - 0
     - 204 to 242
     - 120 to 147
     - 0
     - 0
     - 103 min
   * - ``construct_n512``
     - 30,728
     - 0
     - 40 %
     - 780.9
     - 60.2
     - 1457.0
     - 23.5
     - 0
     - 174 to 205
     - 102 to 126
     - 0
     - 0
     - 71 min
   * - ``crc_l2``
     - 34,068
     - 3
     - 41 %
     - 220.8
     - 75.3
     - 985.5
     - 29.2
     - 0
     - 233 to 272
     - 135 to 163
     - 0
     - 0
     - 94 min
   * - ``crc_l4``
     - 40,585
     - 3
     - 41 %
     - 315.0
     - 41.8
     - 1016.9
     - 29.2
     - 0
     - 232 to 285
     - 134 to 172
     - 0
     - 0
     - 123 min
   * - ``dec_chbuf_n256``
     - 27,869
     - 0
     - 41 %
     - 538.5
     - 88.9
     - 1095.0
     - 37.7
     - 0
     - 209 to 253
     - 124 to 156
     - 0
     - 0
     - 75 min
   * - ``dec_seq_n512_l8``
     - 1,867
     - 0
     - 44 %
     - 364.8
     - 68.5
     - 863.3
     - 41.8
     - 0
     - 105 to 118
     - 54 to 62
     - 0
     - 0
     - 5 min
   * - ``dma``
     - 20,387
     - 7
     - 22 %
     - 689.1
     - 16.8
     - 1023.5
     - 7.1
     - 78
     - 219 to 305
     - 128 to 192
     - 0
     - 0
     - 48 min
   * - ``enc_back_fill``
     - 8,623
     - 0
     - 43 %
     - 538.5
     - 61.6
     - 893.7
     - 38.4
     - 0
     - 119 to 140
     - 65 to 79
     - 0
     - 0
     - 20 min
   * - ``enc_back_select``
     - 11,246
     - 0
     - 46 %
     - 515.4
     - 57.4
     - 1031.4
     - 33.7
     - 0
     - 124 to 150
     - 70 to 88
     - 0
     - 0
     - 21 min
   * - ``enc_back_stream``
     - 1,412
     - 0
     - 47 %
     - 1069.1
     - 27.0
     - 1188.1
     - 25.6
     - 0
     - 129 to 140
     - 64 to 69
     - 0
     - 0
     - 4 min
   * - ``enc_back_uci``
     - 9,372
     - 0
     - 42 %
     - 768.7
     - 26.8
     - 1088.9
     - 22.9
     - 0
     - 124 to 145
     - 69 to 84
     - 0
     - 0
     - 16 min
   * - ``enc_back_uci_read``
     - 31,566
     - 0
     - 39 %
     - 212.6
     - 95.6
     - 930.8
     - 50.7
     - 0
     - 78 to 82
     - 48 to 52
     - 0
     - 0
     - 94 min
   * - ``enc_cache_store``
     - 10,585
     - 9
     - 22 %
     - 532.5
     - 61.8
     - 937.0
     - 11.9
     - 4
     - 153 to 198
     - 92 to 122
     - 0
     - 0
     - 23 min
   * - ``enc_crc``
     - 8,516
     - 0
     - 41 %
     - 393.8
     - 33.9
     - 1160.1
     - 27.8
     - 0
     - 110 to 132
     - 60 to 76
     - 0
     - 0
     - 36 min
   * - ``enc_rows``
     - 24,605
     - 0
     - 39 %
     - 507.5
     - 43.8
     - 944.9
     - 28.1
     - 0
     - 128 to 147
     - 74 to 88
     - 0
     - 0
     - 49 min
   * - ``enc_xform``
     - 13,912
     - 0
     - 41 %
     - 762.1
     - 51.2
     - 1191.5
     - 32.6
     - 0
     - 150 to 172
     - 85 to 99
     - 0
     - 0
     - 23 min
   * - ``llr_buf``
     - 17,130
     - 24
     - 26 %
     - 633.4
     - 11.8
     - 973.0
     - 10.5
     - 713
     - 190 to 339
     - 139 to 212
     - 0
     - 0
     - 60 min
   * - ``path_l8``
     - 14,386
     - 0
     - 41 %
     - 321.7
     - 58.0
     - 1058.6
     - 36.1
     - 0
     - 122 to 147
     - 70 to 88
     - 0
     - 0
     - 43 min
   * - ``pe_cross_n32_l2``
     - 16,168
     - 0
     - 3 %
     - 520.7
     - 67.2
     - 1062.8
     - 39.1
     - 0
     - 125 to 156
     - 72 to 98
     - 0
     - 0
     - 36 min
   * - ``pe_node``
     - 15,711
     - 0
     - 41 %
     - 392.7
     - 75.7
     - 1096.4
     - 42.6
     - 0
     - 128 to 150
     - 73 to 88
     - 0
     - 0
     - 37 min
   * - ``pe_path_n1024``
     - 40,493
     - 12
     - 43 %
     - 272.4
     - 47.8
     - 949.2
     - 3.5
     - 124
     - 219 to 290
     - 132 to 178
     - 0
     - 0
     - 80 min
   * - ``psum_l8_n64``
     - 34,271
     - 0
     - 40 %
     - 224.5
     - 72.3
     - 986.2
     - 37.9
     - 0
     - 174 to 213
     - 104 to 135
     - 0
     - 0
     - 129 min
   * - ``ratercv_n1024``
     - 39,462
     - 18
     - 21 %
     - 203.2
     - 33.7
     - 1231.4
     - 21.0
     - 446
     - 197 to 358
     - 117 to 218
     - 0
     - 0
     - 100 min
   * - ``ratercv_n256``
     - 30,704
     - 0
     - 41 %
     - 210.5
     - 38.8
     - 1216.6
     - 24.6
     - 0
     - 185 to 218
     - 111 to 134
     - 0
     - 0
     - 161 min
   * - ``regs``
     - 6,039
     - 0
     - 43 %
     - 873.3
     - 36.7
     - 1141.2
     - 26.8
     - 0
     - 132 to 155
     - 67 to 79
     - 0
     - 0
     - 13 min
   * - ``sched_admit``
     - 16,678
     - 0
     - 42 %
     - 254.9
     - 53.1
     - 873.9
     - 28.0
     - 0
     - 162 to 190
     - 92 to 111
     - 0
     - 0
     - 26 min
   * - ``sched_engine``
     - 4,616
     - 0
     - 45 %
     - 534.2
     - 12.5
     - 958.3
     - 6.0
     - 0
     - 126 to 146
     - 64 to 75
     - 0
     - 0
     - 12 min
   * - ``sched_latency_n256``
     - 37,005
     - 0
     - 41 %
     - 271.6
     - 40.9
     - 1031.9
     - 25.6
     - 0
     - 201 to 238
     - 118 to 145
     - 0
     - 0
     - 94 min
   * - ``sched_launch``
     - 18,631
     - 7
     - 43 %
     - 125.6
     - 40.4
     - 836.6
     - 12.3
     - 916
     - 176 to 229
     - 104 to 136
     - 0
     - 0
     - 30 min
   * - ``sched_parse``
     - 1,051
     - 0
     - 5 %
     - 379.7
     - 12.5
     - 857.2
     - 6.0
     - 0
     - no tree
     - no tree
     - 0
     - 0
     - 3 min
   * - ``sched_queue``
     - 8,671
     - 18
     - 18 %
     - 1022.4
     - 95.1
     - 1364.8
     - 24.1
     - 1,249
     - 159 to 213
     - 93 to 126
     - 0
     - 0
     - 19 min
   * - ``sched_record_d8``
     - 32,445
     - 0
     - 42 %
     - 376.4
     - 81.0
     - 1060.2
     - 43.0
     - 0
     - 212 to 245
     - 124 to 148
     - 0
     - 0
     - 123 min
   * - ``sched_timer``
     - 2,948
     - 0
     - 47 %
     - 747.8
     - 65.5
     - 1028.6
     - 38.2
     - 0
     - 118 to 134
     - 60 to 71
     - 0
     - 0
     - 8 min

Cells are the placed standard cells with tap cells, buffers and hold buffers,
and without fill cells. Utilisation is that of the placed cells and macros in
the core. The wall time runs from the start to the end of each run's flow.
Each run was its own ``make pnr PNR_RUNS=<run>`` in its own clone, beside
other builds, so the wall times are longer than on an idle machine. The
``llr_buf``, ``dma`` and ``sched_latency_n256`` runs were continued from their
own global routing result after an interruption, and their wall time is the
sum of the flow's stage times (``dma`` was stopped in detailed routing when
the machine ran out of memory). ``dma`` and ``dec_chbuf_n256`` ran side by
side with two cores each, beside the synthesis of both tops. The runs of ``pe_cross_n32_l2``,
``construct_n512`` and ``construct_n1024`` were placed side by side, and each
was routed alone, after the one before it had finished, so their wall times
include that wait, as do those of ``crc_l4``, ``ratercv_n1024`` and
``ratercv_n256``, which followed in the same way (``ratercv_n256`` waited
about an hour). Their detailed routing took 21.8 GB at its peak in
``pe_cross_n32_l2``, whose die its ports set, 17.5 GB in ``ratercv_n1024``,
13.7 GB in ``crc_l4``, 13.1 GB in ``construct_n1024``, 10.6 GB in
``construct_n512`` and 10.1 GB in ``ratercv_n256`` (the router's log).

Only the runs with macros have hold buffers. Those of ``sched_queue``,
``sched_launch`` and ``enc_cache_store`` sit on paths from input ports to the
address and data pins of their macros, whose hold time is 50 ps, and those of
``pe_path_n1024`` between its stage bank's result register and the bank's
data pins. ``sched_launch`` repairs hold with a 20 ps margin
(``syn/config.mk``), because its first run with this SDC, without the margin,
left -3.1 ps of BC hold on such a path after routing. The worst BC hold path of
``pe_path_n1024`` (+3.5 ps) is one of those. The reports that show where the
713 hold buffers of ``llr_buf`` sit were not kept, so their paths are not
given here, and where the 78 of ``dma`` sit was not read from its layout.
The worst BC hold path of ``dma`` runs from the record writer's staged data
register to a data pin of its queue macro. The worst hold path of ``llr_buf`` starts at
its ``s_axis_llr_tuser`` input. Where the 446 hold buffers of
``ratercv_n1024`` sit was not read from its layout. Its worst hold path runs
from the ``start_c_init`` input to the scrambling seed register.

``sched_parse`` has neither a flop nor a clock port, so it has no clock tree,
and the SDC times its ports from the ideal edge of a virtual clock, because the
flops on both sides of it share one insertion delay. Its worst setup path runs
from the CORESET size field of the descriptor to ``bad``.

The worst setup paths of ``path_l8``, ``pe_path_n1024``, ``pe_cross_n32_l2``,
``crc_l4``, ``enc_back_fill``, ``enc_xform``, ``enc_cache_store``,
``sched_timer``, ``dec_seq_n512_l8``, ``dma`` and ``dec_chbuf_n256`` start
at input ports of the unit (``path_l8`` at ``split_pen1`` into its selector,
``pe_cross_n32_l2`` at ``op`` into a split metric register, ``crc_l4`` at
``fold_valid`` into the CRC table's low word register, ``dma`` at ``rst``
into its record queue, ``dec_chbuf_n256`` at ``wr_n_log`` into the read
register of a lane). That of ``llr_buf`` runs from its
``occ_query_seq`` input to its ``occ_query_length`` output. Those of
``regs``, ``sched_latency_n256``, ``construct_n512``,
``construct_n1024``, ``ratercv_n1024`` and ``ratercv_n256`` start at a flop: the write data
holding register of ``regs`` into the decode ring's producer index, a latency term register
of ``sched_latency_n256`` into its ``lat_t_sum`` output, a leaf-map base
register of ``construct_n512`` into the interleaver's read window, the tree
walk's stage register of ``construct_n1024`` into the node classifier, a
bundle size register of ``ratercv_n1024`` into the read unit's address
register, and the read unit's index register of ``ratercv_n256`` into the
same address register. The worst paths of ``crc_l2``,
``enc_back_uci_read``, ``enc_rows``, ``psum_l8_n64`` and ``sched_record_d8``
were not read from their reports, and those of the other runs run from a flop
or a macro to a flop or an output.

Runs without a clean row
~~~~~~~~~~~~~~~~~~~~~~~~

Every run of ``PNR_RUNS`` has a row above. Three runs of ``syn/config.mk``
are outside ``PNR_RUNS``. ``pe_cross_n512_l4`` has not been run, because its
die is set by its 12,964 ports, about 3.6 times the area of that of
``pe_cross_n32_l2``, whose detailed routing already took 21.8 GB of the
machine's 23 GB. The cross-path logic is laid out at L = 2 in
``pe_cross_n32_l2``. ``path_l4`` (the default of ``FSL_UNIT``) and
``dec_n32_l2`` are kept for runs by hand and have no row.

Macros and the power grid
~~~~~~~~~~~~~~~~~~~~~~~~~

The platform's power grid script, which the flow uses as shipped, runs VDD
and VSS straps on M5, 0.12 um wide with each net at a pitch of 5.4 um. It
connects a macro only through M4 to M5 vias where a strap crosses the macro's
M4 power pins. A macro at least 5.52 um wide (one pitch and one strap) holds a
whole strap of each net wherever it is placed. A narrower one is connected
only where its placement happens to put a strap of each net over it, and the
flow stops in power grid generation (``PDN-0233``) when one is missed.

The RAM wrappers of the two builds pick these macros (widths from the
platform's LEF files):

.. list-table::
   :header-rows: 1

   * - macro
     - width (um)
     - stores
     - reached by the power grid
   * - ``fakeram7_256x32``
     - 8.36
     - occasion buffers (fsl_llr_buf)
     - always, wider than 5.52 um
   * - ``fakeram_32x46``
     - 6.08
     - stage LLRs at N = 1,024 (fsl_pe_path, gNB)
     - always, wider than 5.52 um
   * - ``fakeram_64x22``
     - 5.89
     - leaf map (fsl_dec)
     - always, wider than 5.52 um
   * - ``fakeram_64x20``
     - 5.32
     - schedule (fsl_dec)
     - not always, because it is narrower than the pitch
   * - ``fakeregfile_32x46``
     - 6.08
     - decode job queue, jobs and keys (fsl_sched)
     - always, wider than 5.52 um
   * - ``fakeregfile_64x64``
     - 8.36
     - decode job queue figures and launch queue (fsl_sched), CRC table
       (fsl_crc), combining store at N = 1,024 (fsl_ratercv, gNB)
     - always, wider than 5.52 um
   * - ``fakeregfile_128x64``
     - 8.36
     - result queue (fsl_dma), leaf-map cache (fsl_enc_front), coded-bit
       deinterleaving store (fsl_ratercv, gNB)
     - always, wider than 5.52 um

The coded-bit deinterleaving store would be two ``fakeram_512x8`` (4.18 um)
a bank in ``fsl_ram_sp``, so it uses ``fsl_ram_sp_packed`` and one
``fakeregfile_128x64`` a bank instead. ``make test-common`` runs its bench a
second time with ``FSL_ASAP7_MACROS`` defined and the macro models of
``dv/gates/fsl_macro_models.v``. That run checks the macro branches of
``fsl_ram_sp_packed`` (at 1,024 x 7 bits, the store's size, and at 1,000 x 12
bits, two macros deep), ``fsl_ram_sp`` and ``fsl_ram_1r1w`` against a
reference memory in the bench under random reads and writes.

With its 16 register files the run ``ratercv_n1024`` passes power grid
generation and has a clean row. The engine's schedule store still uses
``fakeram_64x20``. No layout run
contains ``fsl_dec`` whole, so no run of ``PNR_RUNS`` depends on where those
macros land, but a layout of an engine would.

Modules in the layout runs
~~~~~~~~~~~~~~~~~~~~~~~~~~

Every module of ``rtl/`` is listed below with the runs of the clean rows
above whose top contains it at some depth, at that run's parameters. The
trees were read by elaborating each run of ``syn/config.mk`` in Yosys
(``read_slang`` with ``--keep-hierarchy``, then ``hierarchy``) and listing the
modules below its top. No make target makes this table. The RAM wrappers were
elaborated without ``FSL_ASAP7_MACROS``, which changes only what sits inside
them.

.. list-table::
   :header-rows: 1

   * - module
     - clean runs that contain it
   * - fsl_regs, fsl_regs_ring, fsl_regs_credit, fsl_regs_irq
     - ``regs``
   * - fsl_dma, fsl_dma_fetch, fsl_dma_record, fsl_dma_slice
     - ``dma``
   * - fsl_llr_buf, fsl_llr_buf_store
     - ``llr_buf``
   * - fsl_fifo
     - ``dma``, ``regs``, ``sched_launch``
   * - fsl_ram_sp
     - ``dec_chbuf_n256``, ``llr_buf``, ``pe_path_n1024``, ``ratercv_n1024``
   * - fsl_ram_sp_packed
     - ``ratercv_n1024``
   * - fsl_ram_1r1w
     - ``crc_l2``, ``dma``, ``enc_cache_store``, ``sched_launch``,
       ``sched_queue``
   * - fsl_sched_timer
     - ``sched_timer``
   * - fsl_sched_queue
     - ``sched_queue``
   * - fsl_sched_admit, fsl_sched_late, fsl_sched_stamp
     - ``sched_admit``
   * - fsl_sched_later
     - ``sched_admit``, ``sched_launch``
   * - fsl_sched_launch
     - ``sched_launch``
   * - fsl_sched_engine
     - ``sched_engine``
   * - fsl_sched_record
     - ``sched_record_d8``, at a depth of 8 entries
   * - fsl_sched_latency
     - ``sched_latency_n256``
   * - fsl_ratercv_bundle
     - ``ratercv_n1024``, ``ratercv_n256``, ``sched_latency_n256``
   * - fsl_construct, fsl_construct_walk, fsl_construct_leaf,
       fsl_construct_prefrozen, fsl_construct_class, fsl_construct_dfs,
       fsl_construct_pi, fsl_rel_rom, fsl_il_rom
     - ``construct_n512``, ``construct_n1024``, and ``sched_latency_n256`` at
       N = 256
   * - fsl_crc, fsl_crc_out, fsl_crc_store, fsl_crc_table, fsl_crc_rom
     - ``crc_l2``
   * - fsl_path, fsl_path_sel
     - ``path_l8``
   * - fsl_psum
     - ``psum_l8_n64``
   * - fsl_dec_seq
     - ``dec_seq_n512_l8``
   * - fsl_dec_chbuf
     - ``dec_chbuf_n256``
   * - fsl_pe_node
     - ``pe_node``
   * - fsl_pe_path
     - ``pe_path_n1024``
   * - fsl_enc_crc, fsl_enc_xform, fsl_enc_rows, fsl_enc_cache_store,
       fsl_enc_back_fill, fsl_enc_back_select, fsl_enc_back_uci,
       fsl_enc_back_uci_read, fsl_enc_back_stream
     - the run of the same name (``enc_crc`` and so on)
   * - fsl_ratercv_rows
     - ``enc_back_uci``, ``ratercv_n1024``
   * - fsl_top
     - None. It is too large at every size, because its encoder alone has
       180,467 cells (``make gates``).
   * - fsl_sched
     - None. Its smallest recorded size, one engine at DEC_N_MAX 128, has
       108,734 cells (``make gates``).
   * - fsl_sched_parse
     - ``sched_parse``
   * - fsl_dec
     - None. Its smallest recorded size, N = 128 and L = 2, has 146,316
       cells (``make gates``).
   * - fsl_pe
     - None. It contains only wiring between its parts.
   * - fsl_pe_cross
     - ``pe_cross_n32_l2``, at N = 32 and L = 2
   * - fsl_enc
     - None. It has 180,467 cells (``make gates``), and no parameter
       reduces its front end (92,033 cells, ``make synth-enc``).
   * - fsl_enc_front, fsl_enc_back, fsl_enc_cache
     - None. Each contains only wiring between its parts.
   * - fsl_ratercv, fsl_ratercv_read, fsl_ratercv_deil, fsl_ratercv_pack,
       fsl_ratercv_gold, fsl_ratercv_gold_table
     - ``ratercv_n1024`` (the gNB build) and ``ratercv_n256`` (the UE build
       at N = 256)
   * - fsl_ratercv_triangle
     - ``ratercv_n1024``

fsl_top, fsl_sched, fsl_dec and fsl_enc
have flops and gates of their own around their parts (the registered resets
and slot time copies of fsl_top, for example, and the descriptor and job
registers of fsl_sched), so the runs of their parts leave that logic out of
layout.
