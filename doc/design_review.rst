===========================
Felsite-SCL design review
===========================

The architecture was reviewed before design work by working concrete cases
through it, and the parts that changed as a result were reviewed again. Each
fault found is listed below with its failing case, its severity and the fix
now in the design. The last column names the test or run that covers the
case, or says why there is none.

.. list-table:: Review findings
   :header-rows: 1
   :widths: 33 8 30 29

   * - Failing case
     - Severity
     - Fix or reason for none
     - Covering test
   * - The last decode leaves the free-time stamps near some cycle C0, and the
       next tick comes 5.12 s (2.46e9 cycles, past 2^31) later. A wrap-safe
       max reads the old stamps as future times, so the job is refused
       ``DEADLINE``, and so is every job until the counter wraps.
     - high
     - Every free-time is a busy flag and a stamp, and the flag clears when
       the counter reaches the stamp. Budgets are below 2^30. Its test needs a
       narrowed counter and idle gaps of 2^31 cycles plus and minus one.
     - ``top_idle_gap`` (``CYCLE_W`` = 16, gaps of 2^15 and one cycle either
       side) in ``make test-top``, and the idle-gap tests of
       ``dv/model/tests/test_job.py`` at 2^31 and 2^15, which also show the
       failure with plain stamps, in ``make test-model``.
   * - Three jobs share one tick. The first is refused ``DEADLINE`` at the
       boundary, and the second, decided a cycle later, is still given
       tick + D_ADM as its earliest load start. That cycle is already past,
       so the job starts late and ``TIMING`` fires. After 63 refusals the
       error is 63 cycles.
     - high
     - Each pop, refusals included, has a decision cycle
       d_k = max(tick_k, d_(k-1) + C_ADM), and load start is computed from
       d_k. A job not ready by d_k is refused ``LATE``. Its tests need a boundary
       refusal followed by an admission on idle engines, and 64 jobs on one
       tick.
     - ``top_deadline_boundary``, ``top_refuse_then_admit`` and
       ``top_64_one_tick`` in ``make test-top``, and the matching boundary,
       refusal-then-admission and 64-job tests of ``test_job.py`` in
       ``make test-model``.
   * - The admission arithmetic (three-way wrap-safe max, add, max, add,
       compare, engine choice) is a loop of about 5.9 ns through the
       free-times and cannot close at one decision per 2.083 ns cycle.
     - high
     - Decisions run at the fixed cadence C_ADM, which is part of the formula
       firmware uses, and the latency sums of each job are computed when it
       is queued. Synthesis checks the path.
     - ``top_64_one_tick`` checks the decision spacing, now set by the
       schedule term (C_SCH) for jobs of one tick. ``make synth-job`` times
       the decision path in the scheduler's own run.
   * - An AL8 candidate on CCEs 0 to 7 and an AL4 candidate on CCEs 4 to 7
       need different scrambling on CCE 4 (c(432) in one, c(0) in the
       other). The demapper cannot descramble LLRs that both share, so every
       overlapping candidate fails its CRC.
     - high
     - Rate recovery descrambles per job with the Gold sequence seeded from
       the descriptor's c_init, index 0 at the job's first LLR. Its test needs
       overlapping candidates of two aggregation levels with real
       scrambling.
     - ``top_blind_search_48`` (AL4, AL8 and AL16 candidates sharing CCEs,
       each with its own scrambling) and ``top_single_dci``.
   * - Encode jobs for symbol 12 sit ahead of decode jobs for symbol 10 in
       one in-order queue, so the decodes are refused ``LATE``. A modulator
       that holds ``m_axis_enc`` blocks every decode queued behind an encode
       job.
     - high
     - Each ring has its own queue and credits, and decodes never wait on
       the encoder. Its test stalls ``m_axis_enc`` during a blind search.
     - ``top_enc_stall_blind_search`` in ``make test-top``.
   * - Occasion 21 overflows, so all its jobs end ``INPUT_ERROR``, the one
       flagged last included. Its buffer is never released, the next occasion
       is missed as well, and the LLR stream stays back-pressured until
       reset.
     - high
     - Occasions are released by watermark, moved by the decision of a
       last-flagged job whatever its outcome or by a firmware release write.
       Late occasions at or below the watermark are dropped and counted.
       Its tests need an overflowed occasion followed by normal ones, and an
       occasion that no job names.
     - ``top_overflow_then_normal``, and ``top_backpressured_occasion`` for
       the occasion that no job names, in ``make test-top``, with the occasion
       tests of ``test_job.py``.
   * - A UE monitors two RNTIs. Pruning on the RNTI-masked CRC bits kills the
       transmitted path whenever the job carries the other RNTI, so every
       candidate needs one job per RNTI. 48 candidates become 96 jobs, more
       than the job queue holds and beyond the 72,000-cycle target.
     - medium
     - Only unmasked CRC bits are checked during decoding. At read-out each
       path's masked residual is compared with up to four RNTIs from the
       descriptor, and the record gives the matching index. Its test sends a
       DCI masked with the second listed RNTI.
     - ``dec_dci_a40_al2_r2rnti`` (and its ``_l2`` and ``_l4`` forms),
       ``dec_dci_a40_al4_r4rnti``, ``dec_dci_a40_al2_otherrnti`` and
       ``dec_noise_rntimiss_dci_a136_al8`` in ``make test-dec``,
       ``top_blind_search_48``, which finds one DCI for each listed RNTI, and
       ``test_second_rnti_reports_index_one`` in ``make test-model``.
   * - 64 candidates fill the job queue and eight more descriptor reads are
       issued. Their data cannot be accepted, read data stalls, and an
       encoder payload read waits behind them until the next slot.
     - medium
     - A descriptor read is issued only after a job-queue entry is reserved
       for it, and read data is never stalled. Its test fills the decode
       queue during an encode job.
     - ``top_enc_payload_read_decode_queue_full`` in ``make test-top``, whose encode
       payload read is presented on its tick + 2 while 64 decode jobs of a later slot
       fill the queue and hold every decode result credit (cover
       ``c_payload_read_decode_queue_full``). ``top_64_one_tick`` fills the decode
       queue under the reservation rule, without an encode job.
   * - The modulator stalls for 80 us. A UCI encode job for symbol 3 then
       starts two symbols late and reports ``DONE``, so its bits land in the
       wrong symbol and firmware cannot tell.
     - medium
     - Encode descriptors carry a latest start, a job that has not started by
       then is refused ``LATE`` without streaming, and records carry the
       observed start. Its test stalls the stream across a job's latest
       start.
     - ``top_enc_late`` in ``make test-top``, and the encode timing tests of ``test_job.py`` in
       ``make test-model``.
   * - At E = 8,192 (a triangle of 128 rows) either natural bank skew lets
       beats that straddle a row or column of the coded-bit interleaver hit
       one bank twice, about 128 times per walk. The stall count then depends
       on row lengths modulo 16, and one bank overflows a 512-word macro.
     - medium
     - Beats never straddle a row or column. Cell (r, c) is in bank
       (r + c) mod 16 at word r x 8 + c / 16, a rotate repacks the output,
       and T_rr counts both walks of the triangle.
     - The gNB run of ``make test-ratercv`` has E at triangle sizes T(T+1)/2
       and one either side, every T mod 16, E = 8,192 and E = N - 1, N and
       N + 1, each bit-exact with the model and ending on the cycle of T_rr.
       Its checker asserts the bank rule, that no beat straddles a row or
       column, and that every cell is written once before it is read. At the
       top level, ``top_gnb_interleaver_banks`` in ``make test-top`` (gNB
       bench) runs full triangles and one cell short with the last row on
       every bank, and E = 8,127 to 8,129, each job bit-exact with the model
       and completing on its predicted cycle.
       The encoder's interleaver runs at E = 8,127, 8,128 and 8,129 in
       ``top_enc_uci_straddle`` in ``make test-top`` and in the interleaver
       tests of ``test_nr_encoder.py`` in ``make test-model``.
   * - A 64-leaf rate-1 node at any payload ordinal needs 64 CRC rows folded
       at its end. Done at once that is about 110,000 multiplexers per
       engine, and done serially it is up to 64 cycles that T_core does not
       count.
     - medium
     - The fold handles eight leaves per cycle, and its cycles are counted
       in T_core as fold(s) in the cost of every special node. The first fix,
       codeword-domain rows with one broadcast row per split, was withdrawn
       because it fails in single parity check nodes (see below). Its test is
       the bit-exact comparison with the model on DCI with distributed CRC.
     - Every DCI, BCH and UCI case of ``make test-dec`` compares payload and
       metric bit for bit with the model, with R1 and SPC nodes of up to 16
       leaves (``dec_uci_a189_e1500_*``, ``dec_uci_a180_n1024``). No case has
       a 64-leaf node, so that size is not covered.
   * - Three-cycle beats on stages held in single-port RAM add 96 cycles to a
       decode at N = 1024, where the plan estimated under 60.
     - low
     - The figure was corrected. Both cycle targets keep their margin by
       estimate, about 34,000 of 72,000 cycles for the UE and about 1,600 of
       3,000 for the gNB.
     - ``make test-dec`` checks the done cycle of every engine case, N = 1024
       included (T_core + T_out is 1,676 cycles for
       ``dec_uci_a189_e1500_*``).
       ``top_blind_search_48`` measures 28,046 cycles against 72,000, and
       ``top_gnb_back_to_back`` 1,676 cycles against 3,000.
   * - A slot whose path fails an unmasked CRC bit is refilled with a copy of
       a surviving path. For BCH and UCI, where every CRC bit is unmasked,
       every path left at the end has then passed all CRC bits, so the best
       one is reported ``FOUND`` even when it is wrong, and the CRC no longer
       detects errors.
     - high
     - Failed flags. A failed path keeps its slot and metric and competes in
       every selection, its descendants inherit the flag, and failed paths
       are left out of the final choice.
     - ``dec_noise_allfail_*`` (DCI, BCH and UCI on pure noise, all ending
       ``NOT_FOUND`` on the predicted cycle) in ``make test-dec``, and
       ``test_failed_path_is_kept_not_refilled`` and
       ``test_failed_flag_is_inherited`` in ``make test-model``.
   * - In a two-symbol CORESET an AL2 candidate on CCEs 0 and 1 covers
       resource blocks 0 to 5 in both symbols. 38.211 7.3.2.5 orders its bits
       frequency first, all of symbol 0 and then symbol 1, but reading 108
       LLRs per CCE in CCE order takes resource blocks 0 to 2 of both symbols
       first. The bit order is wrong and the candidate fails its CRC.
       Interleaved CORESETs fail the same way.
     - high
     - The descriptor carries the CORESET duration and the CCE-to-REG mapping
       (REG bundle size, interleaver size, shift index). Rate recovery reads
       the candidate's REGs in frequency-then-symbol order, and the cost of
       that read is part of T_rr.
     - ``top_two_symbol_coreset`` and ``top_interleaved_coreset`` in
       ``make test-top``, and the PDCCH read-order tests of ``test_job.py``.
   * - Both occasion buffers are held, so occasion q is back-pressured. The
       job flagged last of q is decided and moves the watermark to q. When a
       buffer frees, q arrives at or below the watermark and is dropped, and
       the admitted jobs that still have to load from it end
       ``INPUT_MISSING``.
     - high
     - An occasion at or below the watermark is dropped only when no
       admitted job still has to load from it. Otherwise it is stored and
       released after the last such load.
     - ``top_backpressured_occasion`` in ``make test-top``, and
       ``test_late_occasion_kept_for_admitted_job`` in ``make test-model``.
   * - After an idle gap longer than 2^31 cycles, the held previous decision
       time d_(k-1) + C_ADM looks like a future time to a wrap-safe max. The
       next job's decision cycle, and every cycle derived from it, is then
       wrong by a whole counter period, and the job is refused or dispatched
       on a cycle that is already past.
     - medium
     - The previous decision time is held as a busy flag and a stamp, like
       the free-times, and the flag clears when the counter reaches the
       stamp.
     - ``top_idle_gap``, whose last gap follows a refused job, and
       ``test_stale_decision_time_after_long_gap`` in ``make test-model``.
   * - In a single parity check node, choosing the branch other than h_j also
       toggles x_m, where m is the least reliable position of that slot, and
       each codeword bit changes several u bits. One codeword-domain CRC row
       per split, broadcast to all paths, accounts only for x_j, so a path
       that toggled x_m carries a wrong CRC state into its later CRC checks.
     - high
     - CRC rows stay in the u domain. Each special node computes u = x G at
       its end and folds the u of its payload leaves into the CRC state, with
       the fold's cycles in T_core. No split updates the CRC state inside a
       special node.
     - Every engine case of ``make test-dec`` except ``dec_dci_a12_al1`` has
       SPC nodes, from the SPC(2) of ``dec_n8_worked_l*`` to 15 per schedule
       in the N = 1024 UCI cases. The noisy frames (``dec_*_snr*_f*`` and
       ``dec_noise_*``) take the branches that toggle x_m.
   * - With the encoder, up to ENGINES + 4 records arrive on one cycle: a
       decode refusal, two engine results, and an encode refusal, a
       ``BUS_ERROR`` and a ``DONE``. The four-entry merge buffer overflows
       when encode refusals and read errors follow such a cycle, and records
       are lost.
     - high
     - The merge buffer holds sixteen records, which covers the encoder's
       jobs already past its head (four payload slots and eight jobs in the
       front and back ends) finishing beside refusals at the head every other
       cycle. The checker asserts the bound.
     - ``a_record_room`` of ``fsl_sched_record_chk`` in every case of
       ``make test-top``, the encode cases (``top_enc_*``,
       ``top_gnb_enc_*``) included. No cover shows the buffer near its
       sixteen entries, so the bound at full depth rests on the argument.
   * - Twelve encode jobs share a tick and a ``LATEST_START`` while the
       stream is held. The rule that a job is refused ``LATE`` on the cycle
       after tick + ``LATEST_START`` cannot hold for the jobs queued behind
       the first, which reach the head later, one every two cycles.
     - medium
     - A job is refused on max(tick + ``LATEST_START`` + 1, h_k + 1), where
       h_k is its first cycle at the head, and the interface specification
       says so.
     - ``tb_enc`` in ``make test-enc`` holds the stream and checks the
       refusal cycle of every late job against that rule.
   * - A LEAF split of the PAYLOAD leaf at ordinal 15 makes slot 1 from
       slot 0. If the ordinal counter has already stepped to 16 when the
       selection lands, slot 1 takes word 0 by pointer from row 0 and copies
       word 1, and its bit 15 is lost or written into slot 0's path.
     - low
     - Each split latches its ordinal with its row on its issue cycle, and
       selection uses that ordinal for the written bit and for the word
       split of the decision store. The architecture now says so.
     - 59 engine cases of ``make test-dec`` (from ``dec_bch_a32`` on) have a
       LEAF split at an ordinal of 15 modulo 16, and most have a special
       node whose payload leaves span two 16-bit words.
   * - A UCI job with A = 20 and CRC11 has no table rows at ordinals 20 to
       30, which hold the previous job's rows. A split that read the table
       for a CRC leaf would XOR a stale row into the state and the failed
       flag, and a correct path would end ``NOT_FOUND``.
     - low
     - Every CRC and CRC_MASKED split takes e_k and its check index from
       ``cidx`` - A in every mode, and the text now says that no table
       entry is looked up by ``cidx``, rather than that no ``cidx`` is used.
     - The UCI cases of ``make test-dec`` (``dec_uci_*`` and
       ``dec_noise_allfail_uci_*``), each with 6 or 11 CRC leaves.
   * - The decision store was given as L rows of 13 x 16 bits (1,664 data
       flops) but costed as 1,600 data flops.
     - low
     - The last word of each row has 8 bits, so a row has exactly the 200
       bits of K_MAX and the store 1,600 data flops.
     - ``make synth-crc`` (flop count).
   * - A DCI descriptor with A = 141 (K = 165) or a UCI descriptor with
       A = 210 would break the table build and fire the checker's bounds on
       K.
     - low
     - No fix. Such descriptors are not legal codes, and the scheduler
       refuses them ``BAD_DESCRIPTOR`` before it picks an engine, so no
       engine load carries them. The checker's ``a_wide_rows`` (K <= 164
       with a 24-bit CRC) and ``a_k_range`` (K <= 200) state that
       precondition at every load start.
     - ``a_wide_rows`` and ``a_k_range`` in every case of ``make test-dec``.
   * - The CRC row table keeps both sides in one RAM and swaps them at decode
       start. A decode start with no load start since the previous one
       would decode against the rows of the job before, and a table write
       on the decode start cycle would land in the side being activated.
     - low
     - No fix. Every decode start has its own load start, cancelled jobs
       included, and no store write falls on a decode start cycle. The
       checker of fsl_crc asserts both (``a_table_build_per_init``,
       ``a_table_no_write_on_init``), and the engine's checker asserts the
       second for the schedule, leaf-map and channel stores
       (``a_no_write_on_start``).
     - Every case of ``make test-dec`` and ``make test-top``.
   * - Firmware enables a four-entry completion ring, and a descriptor read
       reserves a completion slot. Firmware clears ``CPL_EN``. No record has
       been produced, so ``CPL_BUSY`` is clear and a size write of one entry
       is taken. After ``CPL_EN`` is set again, two records are written to
       slot 0 with ``CPL_CONS`` still 0, and the first is overwritten.
       ``CPL_BUSY`` was also clear for the two cycles a record spends in the
       scheduler's record merge.
     - high
     - ``CPL_BUSY`` is set while any completion slot is reserved, from the
       cycle after the reservation to the record's write response, so base
       and size writes are ignored until every reserved record has been
       written. The interface specification gives the rule and the
       procedure for changing the completion ring.
     - ``a_record_room`` and ``a_busy_open`` of the ring harnesses in
       ``make formal-ci`` (unbounded in ``fsl_ring_cpl-prove``, to depth 17
       in ``fsl_ring-bmc``), their twins in ``fsl_top_ring_chk`` during
       ``make test-top``, and the case ``top_cpl_resize``.
   * - Review of the pipelined processing unit (node registers, registered
       read selects and write stage, second decode start cycle), made from
       the requirements and the architecture's Memories, Scheduler and
       timing, Node schedule and Node semantics sections. R1 and SPC split
       several times in one instruction, and the text does not say whether a
       split copies a slot's node registers and x and m values to the
       slot that takes the copy.
     - high
     - Documented in the architecture, List decisions. A split copies x and
       the flag of x_m directly from the parent. The node registers, m and
       \|alpha_m\| stay in the slot that loaded them and are read through
       node pointers that every selection copies from the parent.
     - ``dec_dci_a40_al2_r1_copy_l8``, ``dec_dci_a40_al2_r1_copy_l2``,
       ``dec_dci_a40_al2_spc_copy_l8`` and ``dec_dci_a40_al2_spc_copy_l2``
       in ``make test-dec``, whose generator refuses a case that loses the
       event, and the covers ``c_r1_first_split_copy`` and
       ``c_spc_first_split_copy`` of ``fsl_pe_owner_chk``.
   * - Same review. The step on which each write of the registered write
       stage takes effect (stage registers, node registers, pointer rows,
       partial sums) is not given per instruction, so a two-cycle F(s - 1)
       after F(s), or G(s + 1) after a one-cycle C(s), could read a stale
       value as far as the text goes.
     - high
     - Documented in the architecture, Write timing, with the step of every
       write per instruction. Both sequences read values written one edge
       before. The checkers of ``fsl_pe`` and ``fsl_pe_path`` assert on
       every read that the registered selects equal what the running stage
       and pointer rows give, and every engine case compares each decision
       with the model.
     - ``fsl_pe_chk`` and ``fsl_pe_path_chk`` in ``make test-dec``.
   * - Same review. The single-port stage RAM is busy on every cycle at
       three cycles a beat, and the text gives no cycle-by-cycle port
       schedule for the last beat of F(8) followed by F(7) at N >= 512.
     - high
     - Documented in the architecture, Stage RAM port schedule, cycle by
       cycle. The port makes one access a cycle. The checker of ``fsl_pe``
       asserts that no stage is read from the RAM while it is being
       written.
     - ``a_no_sram_read_of_written_stage`` of ``fsl_pe_chk`` in the N = 512
       builds of ``make test-dec``.
   * - Same review. The predicted select "G(s + 1) through the pointer
       rows" has no pointer row when the source is the channel buffer, and
       the text does not say how G's partial-sum operand is selected after a
       lazy copy.
     - medium
     - Documented in the architecture, Write timing. G takes its partial
       sums through the pointer table of ``fsl_psum``, whose stage s - 1
       entry the left child's last instruction points at the slot itself,
       and G(n) takes its LLRs from the shared channel word with no slot
       select.
     - ``make test-dec``.
   * - Same review. The second decode start cycle loads a root node's
       channel word. By the review's reading of the node schedule no legal
       code has a node instruction at its root, so every job would pay one
       cycle for a branch that cannot be reached.
     - low
     - Confirmed and removed. Every legal code has at least six CRC leaves,
       no node may hold a CRC leaf, and no node exists above stage 6, so
       every legal schedule starts with F(n). No other step needs the
       cycle, because F(n) reads the channel and no stage register. The
       branch and the cycle are gone, T_core is one cycle shorter for every
       job, and the specification, model, construction unit, sequencer,
       checkers, sequencer proof and vectors changed together.
     - ``make sweep`` over every legal configuration, the case generator's
       check of the first instruction, and ``a_no_root_node`` of
       ``fsl_pe_chk`` in ``make test-dec``.
   * - Same review. The added cycle in T_core changes both latency figures.
     - medium
     - Both were measured again from the model's predictions after the cycle
       was removed (see the row above): 28,046 of 72,000 cycles for
       the UE blind search and 1,676 of 3,000 for the gNB back-to-back
       interval.
     - ``top_blind_search_48`` and ``top_gnb_back_to_back`` in
       ``make test-top``.
   * - Same review, low findings. The reductions' lane mask for F(s) at
       s <= 6, the single-port stage RAM's size formula at N = 32 and 64
       (negative as written), and the interface specification's T_core,
       which depends on the node schedule defined only in the architecture
       document.
     - low
     - Documented. The lane mask is in the architecture, Node schedule, the
       size formula in Memories (no RAM below N = 256), and the node
       schedule's rules moved to the interface specification, Node
       schedule.
     - ``a_node_valid`` of ``fsl_pe_chk`` in ``make test-dec``.
   * - Two decode jobs share ``START`` = S and are written to the ring after
       the strobe of S. Job k - 1 reaches the head after its tick and is
       refused ``LATE`` on d_(k-1) = r_(k-1). Job k reaches the head 3 cycles
       later, within d_(k-1) + C_ADM, so it is admitted on d_(k-1) + C_ADM,
       long after its tick and on a cycle set by memory latency. Firmware
       cannot know its completion before it issues it, and two jobs on one
       late tick get different outcomes.
     - high
     - Each job has a scheduled decision cycle
       s_k = max(a_k, s_(k-1) + C_ADM), chained over every pop from the
       strobes, the descriptors and the ring order alone, where a_k is the
       first strobe at or past ``START`` and is absent for a job that fails
       its checks. A job is decided on max(r_k, s_k) and refused ``LATE``
       when r_k > s_k or when the latest strobe on s_k does not carry its
       ``START``, so memory timing can only turn an admission into a
       refusal. The term s_(k-1) + C_ADM is a busy flag and a stamp like the
       free-times. This replaces the decision rule of the row on three jobs
       sharing one tick.
     - The bound checker of fsl_sched_admit recomputes the decision cycle,
       the schedule stamp and the ``LATE`` outcome of every pop in every
       top-level case. ``top_passed_tick`` and ``top_gnb_passed_tick`` in
       ``make test-top`` run the failing case with two and three jobs, a
       job of the next tick behind them, passed-tick jobs behind a
       ``BAD_DESCRIPTOR`` and a ``DEADLINE`` refusal, a refusal by the checks
       inside a run, a strobe passing during a backlog and a ``START`` that
       no strobe carries.
   * - Encode job 1 is refused ``LATE``, or its payload read returns an
       error, while encode job 0 is still streaming. Its record is written
       before job 0's ``DONE``, and the interface specification gave no order
       for encode records, so firmware and the model could not tell which
       comes first.
     - medium
     - The specification gives the order. Encode records keep ring order,
       except that a refusal can pass an earlier job's ``DONE`` or
       ``BUS_ERROR`` and a ``BUS_ERROR`` can pass an earlier ``DONE``.
       Firmware matches encode records by ``KIND`` and ``TAG``, as it already
       must for decode records. The RTL already behaves so. Holding refusals
       and bus errors behind earlier ``DONE`` records would report them up to
       a whole job later and need a reorder table in the encoder.
     - ``top_enc_order_behind_stall`` in ``make test-top`` (a ``LATE`` and a
       ``BUS_ERROR`` behind a ``DONE`` held on a stalled ``m_axis_enc``),
       with the record order checked by ``fsl_top_ring_chk`` in every
       top-level case. The case accepts every order the rule allows, so it
       does not show that the refusal passed the held ``DONE``.
   * - Review of the scheduled decision rule. A refused job reserves no
       engine time, so whether job j is refused ``LATE`` changes the
       completion of later jobs. gNB, strobes S, S + 1, S + 2 at 1000, 1100,
       1200, one job per tick and a budget between L + 2C - 196 and
       L + 2C - 96 (T_load = L, T_core + T_out = C): job 0 ready on 990 gives
       admitted, ``DEADLINE``, admitted, and job 0 ready on 1001 gives
       ``LATE``, admitted, ``DEADLINE``.
     - high
     - A job refused ``LATE`` because r_k > s_k reserves the load,
       shadow-buffer and engine time that it would have reserved if decided
       on s_k, with its own tick, and nothing where it would have been
       refused ``DEADLINE`` or fallen under the row of a ``START`` that no
       strobe carries. The scheduler keeps the last four strobes and a held
       flag on every stamp for the true-time compares. The exceptions (strobes
       no longer kept, a tick or schedule term more than 2^(CYCLE_W - 2)
       cycles old) are stated in the interface specification and the known
       issues.
     - ``top_late_reserve_gnb_pair_ontime`` and ``_delayed`` in
       ``make test-top`` run the failing case with job 0 ready on 990 and on
       1001, and the generator checks that jobs 1 and 2 have the same
       outcomes and ``OBSERVED`` in both. ``a_decide_rule``,
       ``a_commit_times`` and the stamp checks of ``fsl_sched_chk`` recompute
       every reservation in every top-level case, and
       ``c_late_reservation`` of ``fsl_cover_chk`` is hit.
   * - Same review. A job that is late by x cycles makes every later job of
       the same tick late too, because decisions stay C_ADM apart while the
       scheduled cycles of one tick advance by C_ADM. One late descriptor in
       a 48-candidate search refuses the rest.
     - medium
     - The schedule term advances by C_SCH = 32, which is below the
       shortest T_rr (45), so the load starts of a run of admitted jobs are
       unchanged. A job late by x cycles makes at most
       ceil(x / 28) - 1 jobs behind it late.
     - ``top_late_drain_48_ue_ontime``, ``_delayed20`` and ``_delayed100``
       (one of 48 candidates late by 20 and by 100 cycles, jobs 3 to 6 late
       in the second), ``top_late_drain_bound_ue`` and ``_gnb`` (the last
       job still late and the first on schedule again), and
       ``c_drained_backlog`` of ``fsl_cover_chk``. The blind-search figure
       of ``make test-top`` is unchanged at 28,046 cycles.
   * - Same review. a_k was defined as the first strobe since reset at or
       past ``START``, while the scheduler compares the latest strobe only. A
       ``slot_time`` that steps back, repeats, or has advanced 2^31 slots
       since reset separates the two.
     - medium
     - The specification defines a_k from the latest strobe on
       s_(k-1) + C_ADM or the first strobe after it, as the scheduler does,
       and says that cycles are compared as true times.
     - ``a_decide_rule`` and ``a_chain_matches`` of ``fsl_sched_chk`` in every top-level
       case. No case steps ``slot_time`` back.
   * - Same review. Several rows of the decision table can apply (a job
       that fails its checks and is also late).
     - low
     - The first row that applies decides.
     - ``top_passed_tick`` (a failed-checks job inside a run).
   * - Same review. The ``TAG`` rule for encode jobs named result credits,
       which firmware cannot see, and a ``BUS_ERROR`` of a started job can
       pass an earlier ``DONE`` although results per engine keep issue
       order.
     - medium
     - The rule now names the jobs whose record firmware has not read. The
       per-engine order applies to the decode engines and to the encoder's
       ``DONE`` records, and the specification says that a ``BUS_ERROR``
       can pass. Carrying the error through the encoder's ordered path
       would keep issue order and is not built.
     - ``top_enc_order_behind_stall`` and ``top_enc_bad_and_bus_error``.
   * - Same review. With a 16-bit counter, a chain of about 8,200 decisions
       on one tick without a strobe makes done minus tick pass 2^15 and the
       deadline compare wrap.
     - low
     - Not changed. The shipped counter is 32 bits, where the chain would
       need 2^29 decisions (2^26 since the schedule spacing C_SCH of 32
       cycles, about 1,000 at 16 bits). The limit is stated under
       ``CYCLE_W`` in the interface specification and listed in the known
       issues.
     - None.
   * - Review of the late reservation. The architecture decided a job on
       the first cycle after the previous decision stamp d_(k-1) + C_ADM,
       which never waits for the schedule term. Two early jobs on the strobe
       at T were decided on T and T + 4 instead of T and T + 32.
     - medium
     - The decision also waits until the schedule term is clear or equal to
       the counter, in the architecture and in ``fsl_sched_admit``.
     - ``a_decide_rule`` of ``fsl_sched_chk`` on every decision of every
       top-level case, ``top_64_one_tick``.
   * - Same review. The strobe entries' "after the term" bits were compared
       once when the head job arrived, with no rule for a term no longer
       held. At a 16-bit counter a late job 34,000 cycles after the previous
       decision picked the old term as s_k and left a term that looked
       31,299 cycles in the future, stalling the next job.
     - medium
     - The bits are compared every cycle with held flags. A value whose held
       flag is clear is earlier than every held value, and a term not held
       counts as absent.
     - ``a_decide_rule`` and ``a_chain_matches`` of ``fsl_sched_chk`` in true
       time. No top-level case has a late job after an idle gap at
       ``CYCLE_W`` = 16.
   * - Same review. A late last-of-occasion job released its occasion on
       d_k + D_ADM, so a later job's ``INPUT_MISSING`` depended on whether
       the job ahead was late.
     - medium
     - A reservation holds its occasion through its reserved load start plus
       T_rr, or until d_k + D_ADM if that is later. The Release section says
       so.
     - ``a_reserve_holds`` and ``a_reserve_starts_nothing`` of
       ``fsl_sched_chk``. No top-level case shows the input status effect.
   * - Same review. The two documents disagreed on whether a strobe on the
       decision cycle counts among those kept, and on when a held flag
       clears.
     - low
     - A decision sees the strobes before its own cycle, and held flags clear
       at the end of the cycle. Both documents say so.
     - ``top_late_strobes_lost_ue`` and ``_gnb``, and
       ``c_late_strobes_lost`` of ``fsl_cover_chk``.
   * - Same review. A job whose tick is more than 2^(CYCLE_W - 2) cycles old
       reserves nothing, which can move a later on-schedule completion when
       a later late job reserves inside its time.
     - low
     - Listed as an exception in the interface specification and the known
       issues. At a 32-bit counter it needs 2^30 cycles with fewer than three
       strobes.
     - None. The model tests of ``make test-model`` cover the rule, no
       top-level case reaches it.
   * - Same review. Reset did not list the kept strobes, the schedule term
       and the held flags, and a job that failed its checks after reset
       wrote a term where the specification has none.
     - low
     - Reset clears them, and a failed job writes the term only while it is
       held.
     - ``a_chain_matches`` of ``fsl_sched_chk``, ``top_passed_tick``.
   * - Same review. The drain bound assumed each job behind is at the head
       with its figure by d_(j-1) + C_ADM, which a construction-cache miss
       breaks.
     - low
     - The premise is stated with the miss figure time.
     - None (text only).
   * - Review of the single decode start cycle and the engine's write
       timing. The channel-source row of the write timing omitted the lane
       mask written on F(n), the pointer-row stability sentence contradicted
       the F and G pointer writes, the Units table gave fsl_path pointer
       tables, the right child's partial-sum register was not in Memories,
       the per-path stage RAM at ``DEC_N_MAX`` = 512 is below the macro
       threshold, the channel reaches the node registers through the PEs, a
       RAW code with a root node had no stated outcome, and two rationales
       were stale (the channel store's need of the no-write rule at decode
       start, and the metric sampling for a final R0 or PC).
     - low
     - Corrected in the architecture from a reading of the RTL. The write
       timing gives the lane mask on F(n) at n <= 7 and on F(7), and the
       register-source row is s <= 6 and s < n. Node schedule says that
       F and G select their own bank after writing their pointer entry and
       that C and the nodes have no selection on their last step. The Units
       table puts the stage pointer rows and node pointers in fsl_pe, the
       left partial-sum pointer table in fsl_psum and the decision word
       pointers in fsl_crc, and none in fsl_path. Memories and List
       decisions give the N/2-bit right register and its cascade. The stage
       RAM is one wrapper per path, in flops at N = 256 and 512 and on
       twelve macros at N = 1,024. The node registers have no load that
       bypasses the PEs. A RAW root node is not refused and decodes
       undefined values, which ``a_no_root_node`` flags. The no-write rule
       is explained by the schedule and leaf-map write register, and every
       legal schedule ends with C(n). No decode changed and no new test was
       run for these corrections.
     - ``make test-dec`` with ``fsl_pe_chk`` (``a_no_root_node``) and
       ``fsl_dec_chk`` (``a_no_write_on_start``), as already in the suite.
   * - Review of a proposal to keep encode ``BUS_ERROR`` records in issue
       order by dropping a failed payload slot only once every earlier
       started job has streamed its last beat. With the stream as the
       bottleneck (DCI, N = 512, E = 1,728, eight jobs in flight), the
       failed slot stays taken for about 8 x 27 cycles, and a job of another
       user waiting at the head with ``LATEST_START`` = 100 is refused
       ``LATE``. A failed read also empties the front end, so the next
       pair's first beats are 32 cycles apart at N = 512, E = 864, where
       2I = 28. The proposal also called encode-ring order the issue order
       while refusals still pass, and worded the credit return as the
       record write rather than its answer.
     - medium
     - Not built. The specification keeps the order it states: the
       encoder's ``DONE`` records keep issue order and a ``BUS_ERROR``
       record can pass an earlier ``DONE``. The reviewer's alternative
       (the failed job's tag and times enter the ``DONE`` record queue as
       a flagged entry that skips the front and back ends) needs a
       ``BUS_ERROR`` and a later one-beat job's ``DONE`` to leave the queue
       on one cycle after two failed reads in a row, and was not designed.
       Listed in the known issues.
     - None, since the behaviour is unchanged (``top_enc_order_behind_stall``
       and ``top_enc_bad_and_bus_error`` check records against the stated
       order).
   * - Review of the decision and launch proofs. The load-start list holds
       64 entries and its push takes no ready, and every admitted job holds
       one of the 64 decode result credits, but a job refused ``LATE``
       returns its credit with its record while its reservation stays in
       the list until its load start. With 160 DCI jobs at N = 512 on one
       tick, rung 10,000 cycles late with budgets of 45,000 cycles, 106 to
       117 reservations wait at once by the model, and a push into the full
       list overwrites a waiting entry, which loses a job and duplicates a
       record.
     - high
     - Fixed by the change reviewed in the next three rows. A job that
       reserved time holds its credit until its reservation has left the
       list, so every entry of the list holds one of the 64 credits.
     - ``top_late_reserve_list_full_ue`` in ``make test-top``, with
       ``a_pending_room`` of ``fsl_sched_launch_chk`` and
       ``a_list_holds_credits`` of ``fsl_top_credit_chk``.
   * - Review of a proposal to bound the load-start list by letting a decode
       descriptor read wait while the free decode result credits do not
       exceed the reservations waiting in the list. With 23 admitted jobs
       holding credits and 41 answered reservations waiting,
       ``CREDITS.DEC_RESULT`` reads 41 and still no read is issued until a
       reservation leaves or a record is answered, up to about 1,500 cycles
       at N = 512. No register shows the gate, so a register-level test
       cannot predict the read cycle, and the job's record and interrupt
       move later without a visible reason.
     - medium
     - Removed by the rule of the next row, under which a read needs only a
       free credit and ``CREDITS`` shows every credit that a reservation
       holds.
     - ``top_late_reserve_credit_hold_ue`` in ``make test-top``, and
       ``a_dec_result_exact`` of ``fsl_top_credit_chk``, which checks
       ``DEC_RESULT`` on every cycle of every top-level case.
   * - Same review. An unanswered waiting reservation is counted both as a
       taken credit and as a waiting reservation, so the proposed gate
       needs O + R1 + R2 < 64 where O + R2 < 64 suffices (O taken credits,
       R1 and R2 the waiting reservations with unanswered and answered
       records). With 40 jobs refused ``LATE`` with far reservations and
       slow write responses, after all 40 are in the list and 10 are
       answered, O = 30 and 34 credits are free, yet job 41 waits with 40
       entries in the list and may become late.
     - low
     - Adopted instead of the proposal. A job refused ``LATE`` that reserved
       time keeps its credit through cycle max(load_start, d_k + D_ADM) of
       its reservation and gets it back on the later of that cycle and the
       write response of its record. Every list entry then holds a credit,
       the read gate stays one free credit and ``CREDITS`` stays exact.
       fsl_regs pairs the answered reservation records with the leaves in
       decision order (see Late reservation in the architecture).
     - ``top_late_reserve_list_full_ue`` and
       ``top_late_reserve_credit_hold_ue`` in ``make test-top``, with
       ``a_dec_result_exact`` and ``a_list_holds_credits`` of
       ``fsl_top_credit_chk`` and ``a_held_after_leave`` of
       ``fsl_regs_credit_chk``.
   * - Same review. The proposed ``CREDITS`` wording did not say whether a
       reservation still counts on the cycle it leaves the list (the RTL
       counted it, so a read that the model issues on that cycle came a
       cycle later), gave no interval to a reservation pushed after its
       load start had passed, and spoke of late jobs where only jobs
       refused ``LATE`` that reserve time are meant.
     - low
     - Removed by the rule of the previous row, which counts no waiting
       reservations. The specification names the leave cycle,
       max(load_start, d_k + D_ADM), and ``a_reserve_leaves_on_entry`` of
       ``fsl_sched_launch_chk`` checks that a reservation whose load start
       has passed leaves on the cycle after its push.
     - ``top_late_reserve_credit_hold_ue`` in ``make test-top``, with
       ``a_reserve_leaves_on_entry`` and ``a_dec_result_exact``.
   * - Review of the timer input register. With ``symbol_strobe`` high on
       cycles 1000 (``slot_time`` 7) and 1001 (8) and slot 6 held, a read
       whose handshake is on 1001 returns the previous strobe by the
       proposed rule: 7 as the cycle of ``symbol_strobe`` for slot 8, and 6
       as the strobe's cycle of slot 7. The hardware returns 6.
     - medium
     - A read returns the latest strobe whose cycle is before the read's
       handshake cycle, in the register text and in the row of concurrent
       requests, and the clause on the cycle of ``symbol_strobe`` is gone.
     - ``top_strobe_reads`` in ``make test-top`` (two strobes on
       consecutive cycles, ``SLOT_TIME`` and ``STROBE_CYCLE`` read with the
       handshake on each of the four cycles from the first port strobe on),
       and ``test_read_of_consecutive_strobes_returns_the_strobe_before_the_handshake``
       of ``test_job.py`` in ``make test-model``.
   * - Same review. Three rules did not say whether a strobe on their own
       cycle counts: the encoder's ``LATE`` row (``START`` 8 at the head
       from 1000, slot 7 held, a strobe of slot 9 on 1001), ``DONE_SLOT`` of
       a refusal produced on a strobe's cycle, and ``STROBE_SEEN`` read on
       the cycle of the first strobe.
     - medium
     - The ``LATE`` row and ``DONE_SLOT`` count a strobe on that cycle, as
       fsl_enc and fsl_sched do. ``STROBE_SEEN`` is set once a strobe has
       been taken, and the read row of concurrent requests names
       ``STATUS``.
     - ``top_strobe_reads`` in ``make test-top`` (``DEADLINE`` records
       produced on a strobe's cycle and on the cycle before it, and
       ``STATUS`` read on the first strobe's cycle and after it), and the
       matching tests of ``test_job.py``. The encoder's ``LATE`` row with a
       strobe on the head cycle itself is not run. ``top_enc_late`` and
       ``tb_enc`` refuse jobs already behind the latest strobe.
   * - Same review. The architecture gave fsl_regs only a strobe copy and
       did not say which unit holds the latest strobe. Built with the
       registered strobe and the ``slot_time`` port, ``SLOT_TIME`` would
       hold the slot of the cycle after the strobe.
     - high
     - The architecture names fsl_sched_timer as the holder of the latest
       strobe and the kept strobes, fed from fsl_sched's registered pair,
       and lists them among the registers that start from the new flops.
       fsl_regs reads them from fsl_sched, and no unit takes the port.
     - Every case of ``make test-top``, because the bench drives other
       ``slot_time`` values between strobes. With fsl_sched given the port
       beside its registered strobe, ``top_strobe_reads``,
       ``top_strobe_reset`` and ``top_single_dci`` fail.
   * - Same review. The interface specification cleared "the timer input
       register" in reset, while the architecture clears only the strobe
       flops.
     - low
     - Reset clears the registered strobe.
     - ``top_strobe_reset`` in ``make test-top``: strobes on the two cycles
       before a reset and on its last cycle are ignored, and one on the
       first cycle after it is taken on cycle 1. With the strobe flops left
       out of reset, the case fails.
   * - Same review. The worked example of a strobe gave no conditions (read
       address channel, ``LATEST_START``, checks) and came before a_k, s_k,
       d_k, r_k and c_k were defined.
     - low
     - The example states its conditions and ends the Decisions section.
     - ``test_worked_example_of_a_port_strobe`` of ``test_job.py`` in
       ``make test-model``.
   * - Same review. The one-cycle shift was stated in five places.
     - low
     - The rule is given under Cycle counter and strobes only. The
       ``symbol_strobe`` port row points to it, and ``STROBE_CYCLE`` is the
       counter value on the cycle of the latest strobe.
     - None needed, a change of wording.
   * - Same review. "A write to ``CPL_CONS`` with all four strobes" could be
       read as symbol strobes.
     - low
     - The interrupt section says write strobes.
     - None needed, a change of wording.
   * - Review of the registered edge inputs. The three interface changes
       disagreed on the cycles in reset. With ``rst`` high on cycle 100
       only, the units clear from the registered copy at the end of 101,
       but ``s_axis_llr_tready`` and ``m_axis_enc_tvalid`` followed the port
       and were high on 101, so a first beat taken on 101 was lost with the
       edge register and a stale encoder beat was shown.
     - high
     - The block is in reset on a + 1 to b + 1 when ``rst`` is high on a to
       b. Every edge register, slice and buffer clears on the registered
       copy, and every valid and ready port is also held low by ``rst``
       itself, so no port transfers anything on a to b + 1.
       ``s_axis_llr_tready`` is high on b + 2.
     - ``top_edge_reset_first_cycle_ue`` and the bench's check of every
       ready and valid port from the first cycle of ``rst`` in
       ``make test-top``, the reset case of ``tb_enc_back`` in
       ``make test-enc``, and the ready-after-reset assertion of
       ``make test-llr-buf``.
   * - Same review. On cycle a the peers are in reset while the block's
       valids could still be high, against the AXI reset rule, and AW and W
       taken on cycle a with a = b would have been answered after reset.
     - high
     - As above: the ports are masked with ``rst`` on cycle a, the only path
       from an input port to an output port, one gate deep. The write and
       read cycles of the register slave are defined outside reset only.
     - As above.
   * - Same review. A sentence of Encode timing still had an encode
       descriptor enter its queue two cycles after its second beat, one
       cycle early once read data is registered.
     - medium
     - Three cycles after the handshake of the second beat, as everywhere
       else.
     - ``top_timer_enc_tick_on_head_*`` and ``top_timer_head_on_tick_*``
       in ``make test-top``, which aim at h_k.
   * - Same review. Under an ``m_axi_arready`` stall, whether an encode job
       started or was refused ``LATE`` depended on the issue cycle of a
       waiting descriptor read, which the ports do not show (descriptor
       presented from 20, ``arready`` low 20 to 24, encode tick on 21 with
       ``LATEST_START`` 2).
     - high
     - A descriptor read is issued only on a cycle that begins with the read
       address buffer empty, so only a payload read ever waits behind
       another address, and the start follows from the ports.
     - ``a_descriptor_into_empty`` and ``a_descriptor_presented_next`` of
       ``fsl_dma_chk`` in every top-level case, the same assertion in the
       ``fsl_ring_enc-bmc`` harness of ``make formal-ci`` (which fails at
       step 10 with the old issue rule), and the ``START_OFFSET`` check of
       the seeded random cases with ``arready`` stalls in ``make test-top``.
   * - Same review. The counts that gate an encode start or a register value
       (reads outstanding, payload slots, ``DEC_BUSY`` and ``ENC_BUSY``,
       ``RECORD_WRITE``, the encoder's twelve jobs) had no stated cycles, and
       the registers moved them by one, so an index write to a disabled
       ring on the last busy cycle was undefined.
     - medium
     - Each count is defined from the issue cycle and the handshake of the
       last beat or response, and an encode job counts from its start
       through the cycle its record is produced.
     - ``top_edge_busy_index_write_ue`` in ``make test-top``.
   * - Same review. The occasion buffer's ready rule read "the beat accepted
       on the current cycle leaves the port inside an occasion", so with
       ``tvalid`` low inside an occasion the ready fell and stayed low.
     - medium
     - The ready stays high while the port is inside an occasion at the end
       of the cycle.
     - ``a_ready_inside_port_occasion`` in ``make test-llr-buf``.
   * - Same review. With the ``DONE`` record produced a cycle after the last
       beat, ``DONE_SLOT`` named the slot of a strobe on that later cycle
       while ``OBSERVED`` counted to the beat.
     - medium
     - ``DONE_SLOT`` is the slot of the latest strobe on the cycle the last
       beat is accepted, counting a strobe on that cycle.
     - ``top_edge_done_slot_ue`` in ``make test-top``.
   * - Same review. A record's write data could be handed to the write
       buffer before its own address handshake while ``m_axi_awready`` was
       low, so ``m_axi_wvalid`` could rise before the burst's address.
     - medium
     - The hand-over waits for the record's address handshake as well.
     - ``a_hand_over_after_address`` of the record writer's checker in every
       top-level case.
   * - Review of the packed RAM wrapper of the coded-bit deinterleaving
       store (``fsl_ram_sp_packed``, one ``fakeregfile_128x64`` a bank),
       worked cycle by cycle through its macro branch on the register file
       model against ``fsl_ram_sp``. The cases were a write then a read of
       one cell, a read of a cell on the cycle after a write of another cell
       of its macro word, a write (the only read and write of one cycle that
       the single port allows, which returns the old cell), ``ce`` low,
       ``we`` high with ``ce`` low, back-to-back writes to one macro word
       and to one cell, a read followed by cycles of ``ce`` low while the
       low address bits move, the first reads with the read selects still
       unknown (the wrapper has no reset), reads alternating between the two
       macros of 1,000 x 12 bits, and depths of 1,001 words that leave a
       macro word part empty. No fault found.
     - none
     - None needed. In every case ``rdata`` equals that of ``fsl_ram_sp``,
       unknown values included. After a cycle of ``ce`` low both macro
       branches return an unknown word, and a read sampled then is outside
       the contract of both wrappers. Two properties of the register file
       come from the project's model and not from the platform, whose
       behavioural model of this macro has one port and no mask. A read of a
       word written on the same edge returns the old word, which every write
       of the wrapper depends on, and a mask bit of one enables the write of
       its bit. The triangle never uses ``rdata`` on the cycle after a
       write.
     - The macro-model run of ``tb_common`` in ``make test-common``
       (1,024 x 7 and 1,000 x 12 against a reference memory). It fails on
       seven one-line faults planted in a copy of the wrapper (cell or row
       select not registered, mask on every slot or from the registered
       slot, no read on a write, write without ``ce``, every row enabled),
       and passes with the read selects loaded without ``ce``, which is
       equivalent under the contract. The cycle-by-cycle comparison with
       ``fsl_ram_sp`` was run in Icarus for the review and is not in the
       suite.
   * - Same review. The wrapper takes words of at most 64 bits under
       ``FSL_ASAP7_MACROS`` and does not check it. At 70 x 200 bits, 0x15
       written to cell 5 and read on the next cycle comes back with bits 69
       to 64 unknown where ``fsl_ram_sp`` returns zero, because the write
       data and mask are cut to the macro's 64 bits. Yosys maps the wrapper
       at this size without a warning.
     - low
     - Fixed. A word wider than 64 bits goes to ``fsl_ram_sp`` inside the
       wrapper (``g_wide``), which tiles it over its own macros.
     - ``make test-common``, whose bench has a packed instance of 70 x 200
       bits in both runs and checks in the macro-model run that it builds
       ``g_wide``.
