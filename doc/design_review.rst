Design review
=============

The plan was reviewed before design work by readers who had no part in it, working concrete cases through it. A second reading of the plan later added DR-12 to DR-17, and DR-18 was found by the model's ML check during the design of the list detector. DR-19 to DR-22 come from a review of the plan for the rebuilt order unit, whose steps each hold one job and run a fixed program per mode and layer count, by a reader who had no part in that plan. DR-23 to DR-28 come from two readings of the plan for the wide configuration (64 ports, 16 layers), the second looking for faults beyond the first. Each row gives the failing case, its severity, the fix now in the design, the test or run that shows the fixed behaviour, and the last result of that test or run. Test names are those of ``make test-top`` and ``make test-top-ref`` unless another target is named.

.. list-table::
   :header-rows: 1
   :widths: 5 25 7 25 21 17

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
     - Last result
   * - DR-01
     - A special slot committed as one slot cannot precode its downlink symbols until its own uplink estimates have arrived and every job has retired, well after the downlink air time.
     - critical
     - Slots are processing slots, taken in commit order. Software commits a special slot as two slots, downlink part first. A mixed symbol map remains legal and becomes active when all of its jobs retire. Downlink jobs come first in every job list.
     - ``special_two_slots``: the downlink part flows before the uplink estimates arrive. ``special_mixed_slot`` (both configurations): one mixed slot switches direction, every sample and LLR bit-exact. ``ul_dl_special_back_to_back``.
     - All four passed in the last full ``make test`` run, ``special_mixed_slot`` also at the reference configuration.
   * - DR-02
     - Chase selection evaluated as eight full 8x8 sorted QRs costs about 6,000 complex MACs per job, so a full slot's weights take 82,000 to 109,000 cycles against 64,000.
     - critical
     - Candidate pivot norms come from a Schur-complement recursion, the full sorted QR of the triangular inverse runs once, and ``ilm_order`` is a pipeline of sections of at most 200 cycles each.
     - ``make test-order`` measures the interval between job starts per mode and layer count against 200 cycles, and ``ref_weight_latency`` a full Chase slot's weights from the first and the last estimate beat.
     - On the final tree the worst interval at 8 layers was 198 cycles in every mode (``make test-order``). ``ref_weight_latency`` measured 1,607 cycles from the last and 55,252 from the first accepted estimate beat, both within 64,000.
   * - DR-03
     - With two layers and a full QPSK list, slicing the biased MMSE-DF value picks the inner 16QAM point where ML picks the outer one, so the decision differs from exhaustive ML.
     - major
     - Stages slice the unbiased value and drop the extended model's ``sigma^2 |b|^2`` term, so the cost is the ML metric up to a common constant.
     - ``detect_two_layer_ml`` at both configurations against the model, and ``make test-model`` (``check_detect.py``): two layers with a full QPSK list against exhaustive ML for every modulation of the second layer, and list size 1 against a NumPy decision feedback.
     - ``detect_two_layer_ml`` passed at both configurations and ``make test-model`` passed in the last full ``make test`` run.
   * - DR-04
     - Eight co-scheduled one-layer 256QAM UEs complete up to eight LLR beats from one vector, twice a four-beat credit, so the FIFO overflows under backpressure or the pipeline must stall.
     - major
     - Credits count LLRs, LLRs waiting in the packers stay counted, and credits return when beats leave the port.
     - ``eight_ue_backpressure`` at both configurations, with the FIFO and credit assertions of ``ilm_io_llr``.
     - ``eight_ue_backpressure`` passed at both configurations in the last full ``make test`` run.
   * - DR-05
     - With per-PRB groups the Chase pipeline holds vectors of three groups, so a group-ahead coefficient stream overwrites coefficients still in use or stalls each group.
     - major
     - Each unit requests its own refill when it releases a cache entry, from a weight-store read port of its own, and every stage selects its coefficients by the group marker carried with the vector.
     - ``per_prb_line_rate`` and ``detect_per_prb_line_rate``: distinct weights in every group, bit-exact, no input wait cycle inside the slot. The assertion ``ilm_io_admit_next_group_cached`` checks in every top-level test that both readers hold a group's terms 48 cycles after the first vector of the group before. ``make test-chase`` runs the detector's own line-rate case with a group change every 48 cycles.
     - Both passed at both configurations, with 0 input wait cycles at the reference configuration, and ``make test-chase`` passed, in the last full ``make test`` run.
   * - DR-06
     - A dropped descriptor leaves its PRBs' estimate blocks unmatched, so positional matching shifts every later slot's estimates, and one missing block hangs the slot.
     - critical
     - Blocks are matched by tag, direction and PRB on an in-order walk. Unmatched blocks are discarded and skipped PRBs are loaded as zero estimates, each with FRAMING.
     - ``estimate_framing``: a dropped descriptor's blocks, a missing block, an out-of-order block, with the following slots checked bit-exact.
     - ``estimate_framing`` and ``dl_estimate_framing`` passed in the last ``make test-top`` run.
   * - DR-07
     - After a reset in mid-symbol, with the front end not reset, its stale beats are taken as the next slot's first symbol and every later slot is shifted.
     - critical
     - After reset and after each swap, data beats are discarded with FRAMING until one carries start of slot. An early start of slot closes the active slot with zero fill and is held for the next slot.
     - ``reset_traffic`` and ``data_framing``.
     - ``reset_traffic``, ``data_framing`` and ``reset_port_states`` passed in the last ``make test-top`` run.
   * - DR-08
     - A downlink-only slot never passes through ``ilm_llr``, so a drain condition taken at ``ilm_llr`` either swaps the banks with vectors in flight or never swaps.
     - major
     - A slot is drained when its last vector has reached its output FIFO in either direction and the LLR packers have flushed. The old active page is freed only then.
     - ``dl_consecutive_scales``: consecutive downlink slots with different output scales, bit-exact. Uplink drain by ``back_to_back``. The swap conditions are proved by ``make formal``.
     - ``dl_consecutive_scales`` and ``back_to_back`` passed, and every proof of ``make formal`` held, in the last full ``make test`` run.
   * - DR-09
     - With all three pages in use, a descriptor write met two rules at once, and a repeated commit could run a slot twice.
     - minor
     - Descriptor writes always go to the write page. With no free page they return PSLVERR and COMMIT is refused with OVERFLOW, and neither changes state. A freed page starts empty.
     - ``pages_and_commit``, including a commit in the first cycle after reset.
     - ``pages_and_commit`` passed in the last ``make test-top`` run.
   * - DR-10
     - A fixed 8x8 combining array makes the implementation configuration over 150,000 cells and the array alone over 40,000.
     - minor
     - ``ilm_sfa`` has ports x layers / 4 complex MACs, the weight-engine MAC counts follow the layer count, and layout can run unit by unit.
     - ``make synth`` at the implementation configuration, cells per unit in the README. The combining array now scales, but every unit synthesized so far is still above 40,000 cells, which is listed as a known issue.
     - ``make synth`` was not run for this table. The cell counts are those of the README.
   * - DR-11
     - The 400-cycle QR budget left out the initial column norms and the dependency stalls of the last steps.
     - minor
     - Column norms are computed in the load path, dot products use the unnormalized pivot and are scaled afterwards, and the wait for fresh norms is filled with the normalization of finished pivots.
     - ``make test-qr`` measures 366 cycles per job and lane at 8 layers, including tied column norms, and 183 cycles per job on average with two lanes.
     - ``make test-qr`` passed in its last run, at 366 cycles per job and lane at 8 layers.
   * - DR-12
     - A dropped descriptor's leftover estimate blocks arrive after its slot's jobs have all retired. They are taken as the next slot's estimates, that slot's real start-of-slot block then looks like a later slot's, and every following slot uses the previous slot's channels. When every descriptor of a slot is dropped, waiting for start of slot does not help.
     - critical
     - Every estimate block carries the slot tag given at COMMIT. A block with an older tag is discarded as STALE. A block with a newer tag ends the pending slot's walk, its remaining PRBs are loaded as zero estimates, and the block waits for its own slot.
     - ``estimate_framing``: a stale block from an earlier slot and a block with a newer tag.
     - ``estimate_framing`` passed in the last ``make test-top`` run.
   * - DR-13
     - An uplink slot whose last symbol is lost is closed only by the next start of slot on ``s_axis_rx``, which may be several downlink slots later or never, so the downlink slots miss their air time or the block hangs.
     - major
     - ``IDLE_TIMEOUT`` counts cycles in which the active slot expects an uplink symbol and ``s_axis_rx`` is ready but idle. On expiry the slot is closed with zero fill and FRAMING.
     - ``data_framing``: the idle timeout after a lost last symbol.
     - ``data_framing`` passed in the last ``make test-top`` run.
   * - DR-14
     - With two identical user channels and a small sigma, a column norm obtained by downdating with the rounded ``r_kj`` can be negative or several times too large, so ``r_kk``, the SINR and the filter are wrong.
     - major
     - Column norms are recomputed exactly from the stored column after every update and used both for the sort and for ``r_kk``. Norms are never downdated.
     - ``make test-qr``: identical users at both ends of the sigma range, bit-exact and against NumPy. ``identical_channels`` at the top level.
     - ``make test-qr`` passed in its last run. ``identical_channels`` passed in the last ``make test-top`` run.
   * - DR-15
     - Sixteen one-layer 64QAM UEs whose LLR counts leave half-full last beats. The flush writes sixteen beats covered by only eight entries' worth of credits, so the FIFO overflows, and a vector with fewer than 64 LLRs never returns its unused credits.
     - major
     - One FIFO entry per UE is reserved before the slot's first vector and released when that UE's last beat leaves the port. Each vector takes credits for its own LLR count only.
     - ``sixteen_ue_partial_beats``, with the decoder stalling near the end of the slot.
     - ``sixteen_ue_partial_beats`` passed in the last ``make test-top`` run.
   * - DR-16
     - No outcome was defined for a symbol with the wrong index. Taking it as the next expected symbol shifts every later symbol's LLRs by one place while the counts stay right.
     - major
     - A later index zero-fills the skipped symbols and processes the symbol in its own place. An earlier index, or one that is not an uplink symbol of the map, is discarded.
     - ``data_framing``: an index ahead of the expected one and an index behind or outside the map.
     - ``data_framing`` passed in the last ``make test-top`` run.
   * - DR-17
     - Padding a short uplink symbol with zero receive vectors gives confident false LLRs, about 80 for a 16QAM amplitude bit at 20 dB, because a zero output looks like an inner point.
     - major
     - Padded and zero-filled vectors are marked erased and give LLRs of value 0.
     - ``data_framing``: a short symbol.
     - ``data_framing`` passed in the last ``make test-top`` run.
   * - DR-18
     - Candidate costs taken as the sum of ``w |u - x|^2`` over the stages, on the unbiased values, differ from the ML metric by ``(1 - MSE) |u|^2 / c_M`` per stage after the first. That term depends on the candidate through its cancelled value, so list costs and max-log LLRs are off by up to about 20 LLR units on 4-layer 16QAM.
     - major
     - Each stage's metric also subtracts ``v |u|^2``, with the energy weight ``v = (1 - MSE) / c_M`` stored in the stage's own feedback field. Slicing and the fallback are unchanged.
     - ``make test-model``: ``check_detect.py`` compares float64 candidate costs with the ML metric (within 2e-11) and the bit-accurate list detector with a NumPy list detector. ``detect_two_layer_ml`` and ``detect_modes`` at the top level.
     - ``make test-model`` passed in its last run, and ``detect_two_layer_ml`` and ``detect_modes`` passed in the last ``make test-top`` run.
   * - DR-19
     - Chase at 8 layers and 32 ports: a row operation holds ``L = 8`` lanes however few entries are live, so the Schur recursion costs 2,240 lane-cycles instead of 672 and a Chase job about 5,900. On 32 shared lanes one job's filter phase collides with the next job's recursion, the job period stretches to about 240 to 250 cycles, and 273 jobs take about 66,500 cycles from the first accepted estimate beat.
     - critical
     - Five steps (fill, front, select, sort, filter), each with multipliers of its own and one job at a time, so no step waits on another's lanes. A step's rows live in RAM rings written by one step and read by one, and its cycle count is fixed per mode and layer count. The reference configuration has 56 complex multipliers, 8 more than the plan's 48 (a listed miss), because the selection and the filter need 16 each to stay within 200 cycles at 8 layers.
     - ``make test-order``: the interval between job starts, with results always offered and the weight store always ready, for LMMSE, decision feedback and Chase with lists of 1, 2, 4 and 8 at every layer count (``interval-*-layers-*``), against the bound of 200 cycles in every case. ``ref_weight_latency`` (``make test-top-ref``) fails above 64,000 cycles from the last accepted estimate beat. From the first beat it gives the figure and checks LATE_JOB against it, but does not fail above 64,000.
     - On the final tree, ``make test-order`` passed all 1,116 runs of ``dv/tests/cases/order.txt``. The worst interval at 8 layers was 198 cycles in every mode, set by the post-sort of the sort step, with averages of 182.2 (LMMSE) to 187.8 cycles (Chase, list of 2); at 4 layers the worst was 168, also set by the sort step, whose single lane takes two cycles for each complex product. ``ref_weight_latency`` measured 1,607 cycles from the last and 55,252 from the first accepted estimate beat, both within 64,000.
   * - DR-20
     - The 8 Chase candidates must run side by side (each Schur chain takes about 100 cycles), which keeps 8 reduced copies of ``Ψ`` live with their own pivot orders. The plan forbade step copies, gave one permutation register, and its 1R1W wrappers cannot serve 4 row reads per cycle. The job context also left out ``R`` and had no place for ``F`` until retirement.
     - major
     - The selection step keeps one 1R1W wrapper of ``L`` rows and one pivot register per candidate, and runs its candidates side by side. ``R`` and ``Q1`` are in RAM rings, and the filter keeps ``φ`` in a RAM of its own until the job's words are written.
     - ``chase-distinct-candidate-orders`` in ``make test-order``: Chase jobs at the configuration's largest layer count in which every candidate except the one the free recursion starts with orders the remaining rows differently from the free order, bit-exact. RAM-port assertions of the selection step.
     - ``chase-distinct-candidate-orders`` passed at both configurations with every seed of ``dv/tests/cases/order.txt`` on the final tree.
   * - DR-21
     - Chase with list size 1 run through the Chase program ties the score of Selection Algorithm #1 exactly when two orders detect the weakest layer last (three layers, ``G = [[10, 5, 0.5], [5, 12, 0.5], [0.5, 0.5, 1.2]]``, ``σ^2 = 1``), and then puts layer 1 first where decision feedback puts layer 2, so list size 1 differs from decision feedback.
     - major
     - A Chase job with list size 0 or 1 runs the decision-feedback program. Score ties follow the rule of the numerics specification in the RTL and both models.
     - ``chase-list-one-is-df`` in ``make test-order``: random channels and the three-layer case, each QR result once in decision-feedback mode and once as Chase with list size 1, every word equal apart from the group record's mode and list size. The two scores are equal in exact arithmetic, while in the model's integers they differ by a few units in most placements of the channel on the ports, so the tests draw random isometries onto the ports until the model's scores are equal. ``list_one_equals_df_tie`` (``make test-top``): the same slot in both modes with the three-layer case on a quarter of its PRBs, LLRs equal beat for beat.
     - ``chase-list-one-is-df`` passed at both configurations with every seed of ``dv/tests/cases/order.txt`` on the final tree, and ``list_one_equals_df_tie`` and ``list_one_equals_df`` passed in ``make test-top`` on the final tree.
   * - DR-22
     - With two jobs interleaved on shared lanes, an LMMSE job started 200 cycles after a Chase job waits about 20 cycles for lanes, so a cycle count fixed per mode and layer count does not hold.
     - minor
     - Each step has lanes of its own, so a job waits only for the step ahead of it to be free, and the select and sort steps share only the reciprocal square root. The bound is 200 cycles between job starts for every mode and layer count.
     - ``make test-order``: ``interval-lmmse-after-chase``, ``interval-df-after-chase``, ``interval-one-layer-after-full`` and ``interval-random-mix-*``, every interval against the bound of the job that opens it.
     - The four cases passed at both configurations with every seed of ``dv/tests/cases/order.txt`` on the final tree, worst interval 198 cycles at 8 layers and 168 at 4 layers.
   * - DR-23
     - A DDDSU pattern at 16 layers with per-PRB groups, the special slot committed as a 10-symbol downlink and a 2-symbol uplink processing slot. A slot's jobs start only at the swap before it, so each processing slot lasts at least as long as the next slot's weights. At one job per 400 cycles that is 110,000 cycles for the 26,208-cycle uplink half, and the period needs about 953,800 cycles against 921,600, so the backlog grows by about 32,000 cycles every 2.5 ms.
     - critical
     - The weight engine is to sustain one job every 200 cycles at 16 layers as at 8: four QR lanes of 40 complex multipliers, and order-unit and precoder lanes sized for 200 cycles.
     - ``test-top-wide-dddsu`` (outside CI): a DDDSU sequence of processing slots at per-PRB groups, every slot's weights retired by its swap and no input wait. ``make test-qr`` (wide build), ``make test-prec`` (wide seeds) and ``make order-interval-wide`` measure the job interval of each engine at 16 layers.
     - Not met. The QR lanes take 683 cycles per 80 x 16 job (limit 800, 170.7 on average over four lanes) and the precoder 157.1 cycles per job (worst 188, limit 200), but the order unit starts 16-layer jobs 470 to 610 cycles apart (``make order-interval-wide``), so the engine cannot keep a DDDSU period. ``test-top-wide-dddsu`` on commit adb9e1f measured 155,030 cycles of wait on ``s_axis_rx`` and 419,427 on ``s_axis_dl`` against the timetable.
   * - DR-24
     - One full per-PRB uplink slot at 16 layers with estimates at line rate (17,472 cycles of estimate beats): at 400 cycles a job the last job retires about 110,800 cycles after the first accepted beat, so DEADLINE's 64,000 raises LATE_JOB on every such slot, and the limit from the last beat holds only because the block holds the estimator back for about 90,000 cycles.
     - major
     - As DR-23. At 200 cycles a job the slot would retire about 56,300 cycles after the first accepted beat. The wide targets include the figure from the first beat.
     - ``test-top-wide-weight-timing`` (outside CI): from the last and from the first accepted estimate beat, estimates at line rate, and LATE_JOB not raised.
     - Not met while the order unit takes 470 to 610 cycles a job at 16 layers. ``test-top-wide-weight-timing`` on commit adb9e1f measured 7,191 cycles from the last accepted estimate beat and 169,172 from the first, with LATE_JOB raised.
   * - DR-25
     - A per-PRB group at 16 layers in Chase mode read through one weight-store port: the filter alone is 128 words of 288 bits and the feedback record about 20 more, against 48 cycles.
     - major
     - Each bank holds one store per reader with its own read port. The combiner store's words hold 32 coefficients at the wide configuration (four 288-bit macros side by side), so a group reads 33 combiner words and 35 detector words, each within 36 of 48 cycles. A build-time check in ``ilm_wstore`` and an assertion on each reader's words per group hold it.
     - ``make test-wstore`` at every configuration; the wide per-PRB cases of ``make test-top-wide`` with the assertion ``ilm_io_admit_next_group_cached``.
     - ``make test-wstore`` passed at all three configurations. The wide cases of ``make test-top-wide`` with uplink data passed with the assertion, once the list detector's read of the next group was moved to the admission of the group's first vector. Before that move its 35-word read ended about 51 cycles after that admission, past the 48 the assertion allows, because it started only when the vector reached the detector.
   * - DR-26
     - A full per-PRB Chase slot at 16 layers: the selection scores all 16 possible list layers with 15 Schur pivots each, plus 16 post-sort square roots and 16 unbiasing factors, about 272 reciprocal operations a job on one pipelined unit, so jobs start at least 272 cycles apart.
     - major
     - The number of reciprocal units is a configuration field, ``order_rsqrt_units``: one at the reference and implementation configurations, two at the wide one, where the selection and the post-sort each have their own.
     - ``make test-order`` (wide build): Chase jobs back to back and mixed with the other modes at 16 layers, bit-exact with the model, every interval printed. ``make order-interval-wide`` fails above 200 cycles.
     - Not met. The wide build of ``make test-order`` passed bit-exact with the model in every mode, but Chase jobs with lists of 2 to 8 start 610 cycles apart and the selection step alone holds a job 416 cycles (``make order-interval-wide``).
   * - DR-27
     - The same slot: the 16-layer chain (back-substitution about 90 cycles, ``Phi`` 30, Schur pivots over 200, post-sort over 200, filter and feedback about 100) holds at least four jobs in compute at once, and ``Q1`` must stay until the filter, so a ring or context count fixed at four lets jobs start only about 310 cycles apart.
     - major
     - A chain longer than 200 cycles is to be split into consecutive steps that each hold one job, and every row ring to have a slot for each job in flight between its writer and its last reader.
     - ``make order-interval-wide`` and the ring-slot assertions of each ring.
     - Not built. The steps still run the post-sort's pivots and each candidate's Schur pivots as one chain, the rings keep the slot counts of five steps, and the front holds a 16-layer job 609 cycles (``make order-interval-wide``).
   * - DR-28
     - The implementation build (4 layers) with one uplink descriptor of 6 layers and no co-scheduled partner: no rule drops it, and its job runs on hardware built for 4 layers, corrupting the group silently.
     - minor
     - A descriptor whose own layer count exceeds the configuration's is dropped with MALFORMED, reason LAYERS, and a co-scheduled descriptor that takes its group's total past the configuration's count with reason LAYER_SUM.
     - ``descriptor_layer_limit`` (``make test-top``, ``make test-top-wide``): a 5-layer and a 6-layer descriptor at the implementation configuration, a 9-layer and a 10-layer one and a group past 16 layers at the wide one, each dropped with its reason and the rest of the slot bit-exact.
     - ``descriptor_layer_limit`` passed in ``make test-top``. and in ``make test-top-wide``.
