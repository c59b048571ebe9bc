Test plan
=========

The block is verified at three levels. The transaction-level model in ``dv/model`` is checked against NumPy, SciPy and py3gpp by ``make test-model``, and its accuracy against float64 by ``make accuracy`` and ``make accuracy-dl``. The QR lanes, the order unit, the precoder, the list detector, the combining array, the weight store and the coefficient cache have unit testbenches (``make test-qr`` and ``make test-qr-wide``, ``make test-order``, ``make test-prec``, ``make test-chase``, ``make test-sfa``, ``make test-wstore``, ``make test-cache``), each built at the reference, implementation and wide configurations (``make test-cache`` at the reference and wide ones), and each wide build checks its unit bit-exact against the model at 64 ports and 16 layers with a short case list. The top level runs under the Verilator harness in ``dv/tb``, which drives every AXI4-Stream port and APB with random backpressure and gaps, and compares every ``m_axis_llr`` and ``m_axis_tx`` beat with the bit-accurate model. Top-level tests are listed with their seeds in ``dv/tests/cases/top_impl.txt`` (``make test-top``), ``dv/tests/cases/top_ref.txt`` (``make test-top-ref``) and ``dv/tests/cases/top_wide.txt`` (``make test-top-wide``). A test that fails on the current RTL is listed with its reason in ``dv/tests/known_issues.txt``, and the tables below name it all the same.

The tables map each requirement to the tests that show it. Test names are those of ``make test-top`` unless another target is given. A row that names no test is a gap.

Invariants
----------

.. list-table::
   :header-rows: 1
   :widths: 30 45 25

   * - Invariant
     - Tests
     - Target
   * - ``Q1^H Q1`` within the bound of the weight-engine specification, ``R`` with real positive diagonal
     - Model QR against ``numpy.linalg.qr`` with the bound checked on every dumped case. The RTL QR lanes, bit-exact against the model and checked against NumPy, including tied norms and identical users.
     - ``make test-model``, ``make test-qr``
   * - List size 1 reproduces the ordered MMSE-DF decision
     - Model Chase with one candidate equals decision feedback word for word, and list size 1 against a NumPy decision-feedback detector. ``list_one_equals_df`` detects one slot in decision-feedback mode and again, from the same estimates and samples, in Chase mode with list size 1, checks both against the model and requires equal LLRs from the block. ``list_one_equals_df_tie`` does the same with the three-layer case of DR-21 on a quarter of the PRBs. The order unit test runs each QR result of random channels and of the three-layer case in both modes and requires equal weight-store words apart from the group record's mode and list size.
     - ``make test-model``, ``make test-top``, ``make test-order``
   * - Two layers with a full list equal exhaustive ML
     - NumPy exhaustive ML on the model's two-layer full-list cases, and on four-layer 16QAM with a list of 8. ``detect_two_layer_ml`` compares the model's decision with exhaustive ML on every vector and the block's LLRs with the model.
     - ``make test-model``, ``make test-top``, ``make test-top-ref``

Corner cases
------------

.. list-table::
   :header-rows: 1
   :widths: 24 19 19 19 19

   * - Corner case
     - LMMSE
     - Decision feedback
     - Chase
     - Downlink
   * - Two users with identical channels
     - ``identical_channels``
     - ``detect_corners``
     - ``detect_corners``
     - ``dl_identical_channels``
   * - ``sigma`` (``sqrt(alpha)`` in downlink) at both ends of its range
     - ``sigma_range``
     - ``detect_corners``
     - ``detect_corners``
     - ``dl_alpha_range``, ``dl_identical_channels`` (lower end)
   * - Full-scale saturated inputs
     - ``full_scale``
     - ``detect_corners``
     - ``detect_corners``
     - ``dl_full_scale``
   * - Tied column norms in the sorted QR
     - ``tied_norms``, ``make test-qr``
     - ``detect_corners``
     - ``detect_corners``
     - ``dl_tied_norms``
   * - Ties in the BLAST post-sort
     - ``tied_post_sort``
     - ``tied_post_sort_df``
     - ``tied_post_sort_chase``
     - ``dl_tied_norms`` (Walsh columns)
   * - Mode or allocation change at a slot boundary while a job is late
     - ``late_job``
     - ``detect_late_mode_change``, ``late_job``
     - ``detect_late_mode_change``, ``late_job``
     - ``dl_late_change``, ``dl_late_change_lmmse``
   * - Uplink-downlink switch in a special slot
     - ``special_two_slots``, ``special_mixed_slot``, ``ul_dl_special_back_to_back``
     - ``special_slot_detect``
     - ``special_slot_detect``
     - ``special_two_slots``, ``special_mixed_slot``, ``ul_dl_special_back_to_back``

The post-sort ties use estimates whose columns are Walsh sequences of one amplitude, so the columns are exactly orthogonal with equal norms and every stage of both sorts ties. The tests check that the block chooses as the model does, through the LLRs and port samples, and the model's tie rule is checked against NumPy by ``make test-model``. No unit test of ``ilm_order`` sets up post-sort ties.

Targets
-------

.. list-table::
   :header-rows: 1
   :widths: 30 45 25

   * - Target
     - Tests
     - Target
   * - Full 273-PRB slot, 8 layers, 256QAM, list size 8, per-PRB groups, no stall caused by the block
     - ``ref_full_slot`` (no input wait inside the slot), ``ref_full_slot_backpressure``, ``detect_per_prb_line_rate``, ``per_prb_line_rate``, and in every top-level test the assertion ``ilm_io_admit_next_group_cached`` (both readers hold the next group's terms 48 cycles after the first vector of a group is admitted)
     - ``make test-top-ref``
   * - Uplink weights ready within 64,000 cycles of the last estimate beat
     - ``ref_weight_latency``, ``ref_weight_latency_pause``
     - ``make test-top-ref``
   * - Order unit: at most 200 cycles from one job start to the next in every mode, list size and layer count
     - ``interval-*`` cases of the order unit test (see Order unit)
     - ``make test-order``
   * - Uncoded BER within 0.25 dB of float64 (16QAM 8 layers, 64QAM 4 layers, ``sigma_phi`` 4 degrees and wider)
     - BER sweeps of ``dv/tests/cases/accuracy.txt``
     - ``make accuracy``
   * - LMMSE per-layer SINR within 0.1 dB of float64 up to 30 dB
     - SINR sweep of the same case list
     - ``make accuracy``
   * - 99% of pre-clip LLRs within 2 LSB of float max-log on the same list
     - LLR comparison of the same sweeps
     - ``make accuracy``
   * - Downlink port EVM against float RZF at -45 dB or better at full load
     - EVM sweep of ``dv/tests/cases/accuracy_dl.txt``
     - ``make accuracy-dl``
   * - Two full 273-PRB per-PRB Chase slots back to back at 16 layers, 256QAM, list size 8, no input wait
     - ``wide_full_slot``
     - ``make test-top-wide-full-slot``
   * - Uplink weights within 64,000 cycles of the last and of the first accepted estimate beat at 16 layers, estimates at line rate, LATE_JOB not raised
     - ``wide_weight_timing``
     - ``make test-top-wide-weight-timing``
   * - A DDDSU period at 16 layers and per-PRB groups with no input wait
     - ``wide_dddsu``
     - ``make test-top-wide-dddsu``
   * - 128 LLRs a vector with the decoder ready, no input wait
     - ``wide_llr_packing``
     - ``make test-top-wide``

The throughput tests run at the implementation configuration too, where they check the same rule at 24 PRBs. Only ``make test-top-ref`` runs the specification's full-size case at 8 layers, and only the three wide targets above run it at 16.

Wide configuration
------------------

The wide configuration (64 ports, 16 layers) has its own Verilator build, ``-DILM_TB_WIDE`` with ``rtl/ilm_wide.f``, shared by every case of ``make test-top-wide``. The harness takes the beat widths from the build and fails a run whose ports, model configuration or model records disagree with them (512-bit data beats, 16-layer downlink beats and 256-bit LLR beats at this configuration). The CI case list is short, because the wide build simulates several times slower than the reference build. Each case uses one or two symbols per slot.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Test
     - Stimulus and check
   * - ``wide_cosched_two_ues``
     - LMMSE, decision feedback and Chase with a list of 8, each on its own one-PRB-group range holding two 8-layer UEs, under LLR backpressure and estimate gaps.
   * - ``wide_cosched_four_ues``
     - The three modes on ranges of four 4-layer UEs each, two PRBs a group.
   * - ``wide_cosched_sixteen_ues``
     - Sixteen 1-layer UEs on one range, one slot per mode, group sizes 4, 1 and 2.
   * - ``wide_llr_packing``
     - Sixteen 1-layer 256QAM UEs over all 273 PRBs, so every vector yields 128 LLRs and completes a beat of every UE each fourth vector. The first slot runs under random LLR backpressure and rx gaps, and the second at line rate with the decoder always ready, where any input wait fails the test.
   * - ``wide_dl_slot``
     - Two 8-layer downlink UEs sharing a range (16 layers on 64 ports), a 4-layer UE and a 1-layer UE in the short last range, every amplitude code, backpressure on ``m_axis_tx`` and gaps on ``s_axis_dl``. The TX beat count of the two symbols is checked.
   * - ``wide_special_slot``
     - A processing slot of two downlink symbols and one uplink symbol, 16 layers each way, so the datapath switches direction inside the slot.
   * - ``wide_framing_backpressure``
     - A short and a long estimate block of 512-bit beats (LENGTH), a symbol cut inside a vector (SHORT) and one past its last beat (LONG), with random gaps on every source and LLR backpressure, then a clean slot with no framing event.
   * - ``wide_reset_traffic``
     - A reset in the middle of a 16-layer symbol with the sources still sending, a read of ``ID`` in the first cycle after the quiet cycles, and a slot of three co-scheduled UEs whose estimates are offered during the reset.
   * - ``descriptor_layer_limit``
     - A 9-layer and a 10-layer UE dropped with LAYERS, and a UE that takes a 15-layer group to 17 dropped with LAYER_SUM while the 1-layer UE after it fills the group to 16 (DR-28).
   * - ``register_reset_values``
     - The ``CONFIG`` value of the wide configuration, with the rest of the register map.

Every output beat of these cases is compared with the bit-accurate model at the wide configuration. The three runs outside CI each have a make target of their own and a case in ``dv/tests/cases/top_wide_long.txt``. ``wide_full_slot`` commits the second slot while the first streams and sends the symbols of both at line rate, and counts the input wait over both. ``wide_weight_timing`` sends a full slot's 17,472 estimate beats as fast as ``s_axis_ce`` takes them and fails when the weights are ready more than 64,000 cycles after the last or the first accepted beat, or when LATE_JOB is raised. ``wide_dddsu`` commits three downlink slots, a 10-symbol downlink and a 2-symbol uplink processing slot for the special slot, and an uplink slot, all full-carrier per-PRB groups at 16 layers (Chase with a list of 8 for uplink). It sends every symbol on the radio's timetable, one symbol every 13,104 cycles from the moment the first slot is ACTIVE, and commits each later slot as soon as a page is free. A beat accepted after its due cycle counts as input wait, which the test requires to be zero on both data ports, so every slot's weights must be retired by its swap.

The cover points of the wide configuration are decided where they can be seen. The harness counts the first transfer of each port at its width, so each build hits its own five width points. The model counts a detected 16-layer group in each mode, which at the list detector means all 16 stages. ``wide_llr_packing`` counts the 16-beat completion when every one of its sixteen UEs has delivered a full beat, because by construction beat ``k`` of every UE is completed by the same vector. Four QR lanes cannot be seen at the ports, so the harness counts four consecutive one-PRB estimate blocks of one slot taken within 800 cycles, the job time of one lane at 80 x 16. This shows that the port offered the lanes four jobs at once, not which lane took each.

The DR-28 case also runs at the implementation configuration (``make test-top``), where the dropped UEs have 5 and 6 layers and the co-scheduled group is 3 + 2 layers. The rule existed in the model and the tests already (``malformed_descriptors`` drops a 5-layer UE at the implementation configuration), so no expected value of an existing case changes. ``register_reset_values`` checks the new ``CONFIG`` values of the interface specification, which replace the earlier ones.

Order unit
----------

``make test-order`` compares every weight-store word that ``ilm_order`` writes, and its saturation total, with the model's ``order_job``. The cases below were added for the rebuilt unit, whose steps run a fixed program per mode and layer count.

A job starts when its header word is accepted. In every case that offers QR words without gaps and keeps the weight store ready, the bench measures the cycles from each job start to the next and charges them to the earlier job. The bound comes from one table in the bench, by program and layer count, and is the specification's 200 cycles in every entry. Programs are LMMSE (mode 0 and 3), decision feedback, and Chase with list sizes 0 to 1, 2, 3, 4 to 7 and 8 to 15. The run ends with one ``figure`` line per program and layer count giving the worst and the average interval. About one job in ten is singular (zero estimates or ``SIGMA`` of zero).

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Case
     - Stimulus
   * - ``interval-PROGRAM-layers-L``
     - Ten jobs of one program (LMMSE, decision feedback, Chase with list sizes 1, 2, 4 and 8) at one layer count, for every layer count of the configuration.
   * - ``interval-lmmse-after-chase``, ``interval-df-after-chase``
     - Chase with a list of 8 at the largest layer count, each followed by an LMMSE or decision-feedback job at the same layer count.
   * - ``interval-one-layer-after-full``
     - Every program at the largest layer count, each followed by a one-layer job in LMMSE, decision-feedback or Chase mode.
   * - ``interval-random-mix-0``, ``interval-random-mix-1``
     - 48 jobs each, every mode including 3, every list size field value and random layer counts.
   * - ``chase-distinct-candidate-orders``
     - Four Chase jobs at the largest layer count with lists of 2 to 8, back to back. Every candidate of the list-layer selection other than the one that the free Schur recursion starts with must order the remaining rows differently from the free order with its own row taken out, so no permutation is shared between candidates. The bench draws channels with column norms 10 to 40 dB apart and random mixing between columns, takes ``Ψ`` from the model's ``OrderTrace``, and runs the recursion of each candidate in float64 on it. A channel is kept only when no later pivot lies within rounding of another row and the float64 metrics agree with the trace's candidate metrics, and the candidate orders are printed with the model's ``k*``.
   * - ``chase-list-one-is-df``
     - Eight QR results (random channels, the largest layer count under correlation, and two of the three-layer case of DR-21), each run in decision-feedback mode with another list size and then as Chase with a list of one. Every word must match the model and its twin apart from the group record's mode and list size. The three-layer case is ``H = σ U C`` with ``C^H C = G - I`` and ``U`` a random isometry onto the configuration's ports. The model runs no selection for a list of one, so the bench takes the list-size-1 scores from a Chase job with a list of two and every layer code 0, whose list gain is that of a list of one, draws isometries until the two strong layers tie exactly, and prints the scores.

``list_one_equals_df_tie`` in ``make test-top`` places the same three-layer case, with the same tie condition, on a quarter of the PRBs of an implementation-configuration slot, detects the slot in decision-feedback mode and again as Chase with list size 1, and requires equal LLR beats besides the comparison of both slots with the model.

Each step of the order unit also has a bench of its own, ``make test-order-STEP`` for ``fill``, ``front``, ``select``, ``sort`` and ``filter`` (``dv/unit/order/step_STEP``), which builds the step alone at both configurations, drives its token and the RAM rows it reads from the model's ``OrderTrace``, and compares every RAM write, every token field, the saturation total and the cycles per job with the trace. The benches add cases that real QR results rarely reach: saturating rows, clamped shifts, dead rows and stages, tied norms, rsqrt contention from a second requester and random backpressure. They run outside CI, because their ten Verilator builds would lengthen a two-core CI run that already takes most of its 90-minute aim. Their run time in CI was not measured. The six benches of the order unit share their configuration constants, bit helpers, channel generators and result checks through ``dv/unit/order/order_bench.h``. On the current tree every step bench passes at seed 1 in both configurations (fill 9 and 9 cases, front 14 and 14, select 9 and 9, sort 71 and 43, filter 74 and 58, reference and implementation).

The benches take the configuration's structs from ``dv/unit/order/ilm_order_bench_pkg.sv``, which invokes ``ILM_TYPEDEF_ALL`` for the configuration that ``ILM_CFG_IMPL`` or ``ILM_CFG_WIDE`` selects. Their layer fields keep eight entries at the reference and implementation configurations, so the harnesses drive the same bits at both. The token holds only the configuration's layers, so header entries at or above that count are not carried, and the group record has one ``perm`` entry per layer of the configuration. Its feedback shift therefore starts at bit 46 at the reference configuration, at bit 34 at the implementation configuration and at bit 88 at the wide one, where the layer fields have 16 entries and ``perm`` entries are 4 bits.

``make order-interval-wide`` builds ``ilm_order`` at the wide configuration with a driver that checks timing only (``dv/unit/order/wide/tb_interval.cpp``). It sends ten jobs of each program at 16 layers, then twelve jobs of mixed modes and layer counts, with QR words of random value and the weight store always ready. It compares no word with the model, and it fails if a job does not retire or if an interval exceeds 200 cycles. It runs outside CI. The bit-exact check at 16 layers is the wide build of ``make test-order`` (seed 7 of ``dv/tests/cases/order.txt``), whose short case list of 20 cases and about 74 jobs covers LMMSE, decision feedback, Chase with lists of 1, 2, 4 and 8, layer counts 8, 9, 12 and 16, back-to-back jobs, backpressure and a reset, and compares every weight-store word with the model. It prints the worst interval per program without failing on it. ``--full`` runs the whole case list at the wide configuration, outside CI (three seeds passed on the final RTL, 225 cases each).

Seeds beyond ``dv/tests/cases/order.txt`` are run outside CI through ``dv/unit/order/run.sh`` with a case list of new seeds. A sweep of 400 implementation and 312 reference seeds, on the RTL before the present step changes, passed every case but ``exponent-extremes`` at two reference seeds, where the bench kept a channel whose job did not saturate after 64 draws and so failed its own check that the case saturates. The bench now draws until a job saturates, and stops with an error after 4,096 draws, and both seeds are in the case list. A second sweep on the final RTL, of 300 implementation and 200 reference seeds drawn from ``random.Random(20261222)``, passed all 65,700 cases, with worst intervals of 198 cycles at 8 layers and 168 at 4. ``dv/unit/order/run.sh`` reads the known-issues list like the top-level runner, with each case named ``CONFIG/SEED/CASE``.

Design review
-------------

.. list-table::
   :header-rows: 1
   :widths: 10 60 30

   * - Row
     - Tests
     - Target
   * - DR-01
     - ``special_two_slots``, ``special_mixed_slot``, ``ul_dl_special_back_to_back``, ``special_slot_detect``
     - ``make test-top``, ``make test-top-ref``
   * - DR-02
     - Job interval per mode at 8 layers measured by the order unit test. ``ref_weight_latency`` measures a full slot's weights at the top level.
     - ``make test-order``, ``make test-top-ref``
   * - DR-03
     - ``detect_two_layer_ml``
     - ``make test-top``, ``make test-top-ref``
   * - DR-04
     - ``eight_ue_backpressure``
     - ``make test-top``, ``make test-top-ref``
   * - DR-05
     - ``per_prb_line_rate``, ``detect_per_prb_line_rate``
     - ``make test-top``, ``make test-top-ref``
   * - DR-06
     - ``estimate_framing``, ``dl_estimate_framing``
     - ``make test-top``
   * - DR-07
     - ``reset_traffic``, ``data_framing``, ``dl_reset_mid_symbol``, ``reset_ports_lmmse``, ``reset_ports_df``, ``reset_ports_chase``, ``reset_ports_downlink``, ``reset_ports_mixed``
     - ``make test-top``
   * - DR-08
     - ``back_to_back``, ``back_to_back_overlap``, ``dl_consecutive_scales``, ``dl_minimal_two_slots``. The swap conditions are proved by ``make formal``.
     - ``make test-top``, ``make formal``
   * - DR-09
     - ``pages_and_commit``, ``event_commit_at_swap``, ``reset_during_commit``
     - ``make test-top``
   * - DR-10
     - Cells per unit from synthesis at the implementation configuration. No simulation test applies.
     - ``make synth``
   * - DR-11
     - Cycles per QR job, including tied column norms.
     - ``make test-qr``
   * - DR-12
     - ``estimate_framing``, ``reset_ports_*`` (the estimator's blocks of the slot cut by reset arrive with an older tag)
     - ``make test-top``
   * - DR-13
     - ``data_framing``, ``idle_timeout_boundary``, ``dl_framing``
     - ``make test-top``
   * - DR-14
     - Identical users at both ends of the noise range in the QR unit test, ``identical_channels``, ``detect_corners``, ``dl_identical_channels``
     - ``make test-qr``, ``make test-top``
   * - DR-15
     - ``sixteen_ue_partial_beats``
     - ``make test-top``
   * - DR-16
     - ``data_framing``, ``dl_framing``
     - ``make test-top``
   * - DR-17
     - ``data_framing``
     - ``make test-top``
   * - DR-19
     - ``interval-*`` cases at both configurations. ``ref_weight_latency``, which fails above 64,000 cycles from the last accepted estimate beat and gives the figure from the first.
     - ``make test-order``, ``make test-top-ref``
   * - DR-20
     - ``chase-distinct-candidate-orders``
     - ``make test-order``
   * - DR-21
     - ``chase-list-one-is-df``, ``list_one_equals_df_tie``
     - ``make test-order``, ``make test-top``
   * - DR-22
     - ``interval-lmmse-after-chase``, ``interval-df-after-chase``, ``interval-one-layer-after-full``, ``interval-random-mix-*``
     - ``make test-order``
   * - DR-23
     - ``wide_dddsu``. The 200-cycle job interval at 16 layers is measured by the QR, order and precoder benches.
     - ``make test-top-wide-dddsu``, ``make test-qr``, ``make test-order``, ``make test-prec``
   * - DR-24
     - ``wide_weight_timing``
     - ``make test-top-wide-weight-timing``
   * - DR-25
     - ``wide_full_slot``, ``wide_cosched_two_ues`` (distinct weights in every one-PRB group of each mode)
     - ``make test-top-wide-full-slot``, ``make test-top-wide``
   * - DR-26
     - Order bench at 16 layers
     - ``make test-order``
   * - DR-27
     - Order bench at 16 layers with the ring-slot assertions
     - ``make test-order``
   * - DR-28
     - ``descriptor_layer_limit`` at the implementation and wide configurations, ``malformed_descriptors``
     - ``make test-top``, ``make test-top-wide``

Reset
-----

The block has one clock domain and one reset, so every reset test resets the whole block. The harness fails a test if any ready, ``pready``, output valid or ``irq`` is high while ``rst_n`` is low or in the two cycles after it rises. Upstream sources are never reset with the block, and the sources of the next slot offer their beats from the cycle ``rst_n`` rises. Each ``reset_ports_*`` test runs four rounds in its mode (``lmmse``, ``df``, ``chase``, ``downlink``, and ``mixed`` for a slot whose downlink part is cut before its uplink part starts), each ending with a slot started in the first cycles after reset and compared with the model beat for beat:

.. list-table::
   :header-rows: 1
   :widths: 30 45 25

   * - Reset point
     - Stimulus
     - Tests
   * - ``s_axis_ce`` mid-block, both QR lanes busy
     - Reset one beat into the third estimate block, the first two blocks being two-layer jobs, one for each lane. The estimator then sends the rest of the cut slot, whose tag is 128 or more so that it reads as older than the tags that restart at 0.
     - ``reset_ports_lmmse``, ``reset_ports_df``, ``reset_ports_chase``, ``reset_ports_downlink``, ``reset_ports_mixed``
   * - ``s_axis_rx`` or ``s_axis_dl`` mid-symbol
     - Reset in the middle quarter of the second symbol, the rest of the slot still queued at the source.
     - ``reset_ports_*``, ``reset_traffic``, ``dl_reset_mid_symbol``
   * - ``m_axis_llr`` or ``m_axis_tx`` held with data in the FIFOs
     - The output port is held from the commit until the input of its direction has taken nothing for 200 cycles, then reset.
     - ``reset_ports_*``, ``reset_traffic``
   * - APB COMMIT held
     - While a slot streams, the next slot's page is written and COMMIT is started. Reset lands with ``pready`` low in its access phase.
     - ``reset_ports_*``, ``reset_during_commit``
   * - A data port holding a start of slot, waiting for one, between symbols or discarding a symbol
     - The port is brought into the state and left there, with nothing else queued, before the reset. The source then sends one more beat of the cut symbol, which must be discarded with NO_SOS or DL_NO_SOS, and a slot of the same direction follows.
     - ``reset_port_states``
   * - ``s_axis_ce`` with the blocks of two committed slots still at the estimator
     - Reset one beat into the third block of the pending slot. In ``reset_estimates_next_tag`` software writes NEXT_TAG in the first cycle after reset with the tag that follows the last one given, every earlier block (the rest of the cut block as one) must be STALE, and the next slot is decoded from its own estimates, which queue behind them. In ``reset_estimates_tag_zero`` NEXT_TAG stays 0, so the cut slot's tag 1 ends the walk of slot 0, whose LLRs must all be zero, and its blocks become the estimates of slot 1.
     - ``reset_estimates_next_tag``, ``reset_estimates_tag_zero``
   * - Access in the first cycle after the quiet cycles
     - An APB write whose setup phase falls in that cycle. The next slot's estimate blocks and a stale data beat are offered from the release, and the tests log the cycle of each port's first transfer.
     - ``reset_ports_*``, ``reset_apb_access_phase``, ``dl_first_cycle_after_reset``, ``reset_traffic``, ``pages_and_commit``

The interface specification serves every APB access from the first cycle after the quiet cycles. The ``tready`` of ``s_axis_rx`` and ``s_axis_dl`` is registered and can first be high one cycle later, and that of ``s_axis_ce`` stays low until a committed slot is PENDING. The harness fails a test in which any of the three is high in the first cycle after the quiet cycles. The specification gives no later cycle in which a stream port must take its first beat, so the tests check the outcome of the first transfers (the framing cause, the tags and the slot's data) and log their cycle without checking it. ``reset_apb_access_phase`` puts the access phase of the first APB read, write or COMMIT in the first cycle after the quiet cycles, with its setup phase in the last quiet cycle.

``register_reset_values`` reads every register of the register map in the interface specification after the first reset, from random flops, and compares it with the map's reset value. It reads them again after a second reset that falls with all three pages committed and with STATUS, the interrupt registers, DEADLINE, IDLE_TIMEOUT, MAL_INFO, the tag registers, FRAMING_INFO and LLR_CLIP away from their reset values, and then reads the page registers of pages 1 and 2 as each becomes the write page. It also fails if an address or reset value in ``include/ilm_regs.h`` differs from the map.

Initial state
-------------

The top-level builds start every flop from a random value (``--x-initial unique``). The seed of these values is derived from the test seed of the case line (splitmix64, folded into 1 to 2^31-1), so the same command repeats a run exactly, initial state included. A run prints the seed on its first line as ``+verilator+seed+N +verilator+rand+reset+2``, and ``+verilator+seed+N`` given on the command line replaces the derived seed (``+verilator+seed+0`` has Verilator draw a new one, which the line shows). A case line may name an initial seed in a third column, and the case is then reported, and listed in ``dv/tests/known_issues.txt``, as ``TEST@N``. ``make test-top-init`` runs the cases of ``dv/tests/cases/top_init.txt`` from the initial seeds 1, 2 and 3 and requires every run to pass with the same output digest, a hash of the cycle and payload of every ``m_axis_llr`` and ``m_axis_tx`` transfer and of every APB read. Equal digests show that these tests behave the same, cycle for cycle, from three different initial states.

``make test-top-sweep``, which ``make test`` does not run, runs every case of ``dv/tests/cases/top_impl.txt`` that names no initial seed of its own from other initial seeds (``SWEEP_SEEDS``, or ``SWEEP_COUNT`` seeds drawn at random, three by default) and prints for each failing run the command and the case line that repeat it. One run with ``SWEEP_COUNT=2`` drew the initial seeds 1435996269 and 988028451 and passed all 166 runs of the 83 cases in 370 CPU-seconds.

Gate-level runs
---------------

``make gate``, outside CI, runs each unit's synthesized netlist (``1_2_yosys.v`` of its ``make synth-UNIT`` run, at the implementation configuration) in two ways. ``GATE_UNITS`` names the units, by default all ten, and ``GATE_NETLIST_DIR`` the results folder of the synthesis runs (by default ``build/syn/results``). A unit whose netlist is missing fails. The target ends with one row per unit and fails unless every unit passed both checks. Every file made from a netlist is written under ``build/gate``.

In the top-level harness, the unit's RTL file is taken out of ``rtl/ilm_impl.f`` and its netlist is built in its place with the ASAP7 combinational cell models, the RAM models of ``syn/models`` and the rest of the RTL. The netlist's packed ports connect by width to the struct ports of ``ilm_top``. Submodules that a hierarchical synthesis keeps are renamed with the unit's name as a prefix (``dv/gate/param_netlist.py``), and a second definition of any module stops the build. The harness runs ``ul_dl_short`` (``GATE_TEST``), a four-PRB LMMSE slot of one uplink symbol followed by a slot of one downlink symbol, and compares every output beat with the model as in ``make test-top``. The run must also end with the output digest of the same case on the RTL, which ``make gate`` runs first, so the netlist matches the RTL cycle for cycle on every transfer and APB read. The library's flop models keep their state in UDP tables, whose outputs Verilator updates at once on the clock edge, so an RTL flop clocked on the same edge can take the new value. The Verilator builds therefore use the flop models of ``dv/gate/asap7_seq.v``, which assign nonblocking.

In Icarus (``iverilog -g2012``), with the library's own cell models, every flop and RAM word starts from X. A bench generated from the netlist's ports (``dv/gate/reset_bench.py``) holds every input at 0 and ``rst_n`` low for 8 cycles, releases ``rst_n`` between clock edges and samples the unit's control outputs in each of the next 32 cycles. The check fails on any X or Z bit. An output counts as control when the unit or pin that receives it acts on it in every cycle without a valid of the same interface to qualify it. These are the handshakes, ``irq``, event strobes, the saturation counts (added every cycle), and the slot, page, bank and register state that other units read. ``dv/gate/control.txt`` lists them per unit, with the struct fields that count in a mixed port (``prefetch.valid`` of ``ilm_io``). Data under a valid (``prdata``, read data, ``out``, ``ws_write``, the AXI payload) is left out. The bench also prints, for the record, every output that is still X at the end and the number of flops with and without reset.

``make gate-top`` builds the harness with every unit of ``GATE_UNITS`` as its netlist at once, under the RTL of ``ilm_top``, and runs the same case. Its reset check, ``make gate-reset-top``, joins the ten unit netlists under the netlist of the ``ilm_top`` glue that ``make synth-top`` leaves (mapped with every unit left as a black box) and checks the top-level pins and every unit's control outputs.

The runs below are of the tree before the structs became sized by the configuration. No gate-level run was made of the current tree, whose units are synthesized through wrappers (see the README's known issues). Results of ``make gate`` at the implementation configuration follow, with the netlists of the synthesis table in the README: ``ilm_qr`` from commit c37cad2, ``ilm_order`` from commit 1ef8ce9 and the eight other units from commit d314887, whose files of those units are the final ones. The harness of the ``ilm_qr`` and ``ilm_prec`` rows was built from the final tree, and that of the other rows from commit dc40b42, whose files differ from the final tree only in the four ``$unsigned`` casts of ``ilm_qr`` (no change in simulation) and in files the harness does not read. The RTL run gave the same digest on both trees. Times are wall-clock on a machine shared with other builds, and a peak is the resident memory of the largest process (GNU ``time``). Cells are the leaf instances of the netlist. The RTL run of ``ul_dl_short`` ended with digest 0xeaf5b7eef47ae707 at cycle 2,669, and every unit that passed ended with the same digest.

.. list-table::
   :header-rows: 1
   :widths: 12 9 12 13 9 12 12 12

   * - Unit
     - Cells
     - ``ul_dl_short``
     - Verilator build
     - Harness run
     - Reset check
     - Icarus compile
     - Icarus run
   * - ``ilm_regs``
     - 26,469
     - PASS, RTL digest
     - 171 s, 0.63 GB
     - 0.4 s
     - PASS, 8 outputs
     - 9.4 s, 0.36 GB
     - 8.4 s, 0.14 GB
   * - ``ilm_sched``
     - 40,784
     - PASS, RTL digest
     - 88 s, 0.82 GB
     - 0.1 s
     - PASS, 18 outputs
     - 2.4 s, 0.42 GB
     - 2.0 s, 0.15 GB
   * - ``ilm_wstore``
     - 3,098
     - PASS, RTL digest
     - 164 s, 0.45 GB
     - 0.4 s
     - PASS, 4 outputs
     - 1.3 s, 0.06 GB
     - 0.7 s, 0.02 GB
   * - ``ilm_llr``
     - 85,516
     - PASS, RTL digest
     - 404 s, 1.71 GB
     - 0.3 s
     - PASS, 2 outputs
     - 9.8 s, 0.86 GB
     - 9.8 s, 0.31 GB
   * - ``ilm_qr``
     - 295,969
     - PASS, RTL digest
     - 1161 s, 7.88 GB
     - 1.2 s
     - PASS, 4 outputs
     - 20 s, 2.88 GB
     - 17 s, 1.05 GB
   * - ``ilm_order``
     - 305,850
     - PASS, RTL digest
     - 969 s, 5.46 GB
     - 0.6 s
     - PASS, 3 outputs
     - 19 s, 2.94 GB
     - 18 s, 1.06 GB
   * - ``ilm_prec``
     - 326,259
     - PASS, RTL digest
     - 1105 s, 6.17 GB
     - 0.9 s
     - PASS, 3 outputs
     - 20 s, 3.21 GB
     - 21 s, 1.17 GB
   * - ``ilm_sfa``
     - 128,030
     - PASS, RTL digest
     - 438 s, 2.57 GB
     - 0.5 s
     - PASS, 6 outputs
     - 8.5 s, 1.29 GB
     - 6.9 s, 0.48 GB
   * - ``ilm_chase``
     - 274,898
     - PASS, RTL digest
     - 1005 s, 5.36 GB
     - 0.7 s
     - PASS, 4 outputs
     - 19 s, 2.79 GB
     - 17 s, 1.02 GB
   * - ``ilm_io``
     - 122,484
     - PASS, RTL digest
     - 672 s, 2.18 GB
     - 0.8 s
     - PASS, 17 outputs
     - 11 s, 1.17 GB
     - 12 s, 0.42 GB

The ``ilm_qr`` netlist of commit d314887 failed ``ul_dl_short``. Its first wrong output was downlink beat 54 at cycle 1,204, whose sample 7 was (-185, 1603) where the model and the RTL give (-184, 1603), from each of the three initial flop states tried. A netlist that Yosys writes from the RTL without mapping failed in the same way, and the QR bench built with it failed from its first job (R[0][0] of 445,279 against 445,281 from the model). The cause is in the front end of synthesis: slang types a one-bit select of a variable whose type is a signed typedef as signed (IEEE 1800-2017, 11.8.1, makes it unsigned), so the rounding terms ``part_t'(value[n])`` of ``ilm_qr_load`` and ``wide_t'(value[n])`` of ``ilm_qr_scale`` added -1 in the netlist where simulation adds 1. The four terms now cast the bit through ``$unsigned``, which changes nothing in simulation, and the netlist of the final tree, in the table, passes with the RTL's digest. The search of ``rtl/`` for the same shape, a cast of a one-bit select, found only these four. A bit of a signed typedef variable used in arithmetic without a cast would go wrong in the same way, and no search for that was made, so the other units rest on their own gate-level runs.

The first harness build of ``ilm_prec`` was stopped by hand to free memory for that search, and the second, on the final tree, passed.

``make gate-top`` was not run. It joins every netlist in one Verilator build, and the single-unit build peaks above add up to about 33 GB against the machine's 24 GB. ``make gate-reset-top`` was not run either. It was queued after the last unit runs, and before it started the disk of the machine filled up with the mutant copies of three CI clones, which ended every running process. The single-unit Icarus compile peaks above add up to about 16 GB.

Both checks were shown to fail on a fault. A copy of the ``ilm_regs`` netlist with one deliberate test bug (cell ``_25909_``, which drives ``prdata[3]``, changed from OA21 to AO21) failed ``ul_dl_short`` at cycle 70 with LAST_TAG read as 0x108 against 0x100. The ``ilm_sched`` reset bench, edited to hold ``rst_n`` high from the start, reported all 18 control outputs unknown.

Reset-known control paths
~~~~~~~~~~~~~~~~~~~~~~~~~

A ready, a valid or another control signal must not be chosen by a data field without reset (a FIFO or skid entry, a RAM word or a pipeline register) in a cycle in which no valid qualifies that field, because the field is unknown from reset until it is first written. After the ``ilm_io`` finding above, the RTL (``rtl/*.sv``) was searched for this pattern in three ways:

* By reading. A script, not kept in the repository, listed for each file the registers written without reset and the data outputs of its FIFO, skid and RAM instances, and every use of them in an index, a condition or a case select was read, together with every assignment to a ready, valid or other handshake signal that has a variable index or a condition.
* ``make gate-reset-rtl`` (outside CI, ``GATE_UNITS`` as for ``make gate``) runs the reset bench of ``make gate`` on a unit's RTL, which Yosys elaborates to generic cells without mapping, so it needs no synthesis run. Case statements are turned into mux trees first, because a Verilog case on an unknown select falls to its default and would hide it. Run on the tree before the fixes below, ``make gate-reset-rtl-ilm_io`` failed like the netlist, with ``ce_beat.lane`` unknown in 32 of 32 cycles. The flop counts that the bench prints count mapped cells only, so they read 0 here.
* Runs that are not kept as targets. A flattened generic netlist of ``ilm_top``, with ``ilm_order`` replaced by a stub, was started from X in Icarus, and every reset flop (1,530) and every wire with a handshake name (613) was checked in each of 40 cycles after reset. It ran once with every input at 0, and once more, after the ``ilm_llr`` fix below, with the data, ``tlast`` and APB address and data pins at X and every valid, select and ready pin at 0. ``ilm_order`` alone was run from X in the Yosys simulator with ``qr_valid`` low and ``qr_word`` unknown, because Icarus had not finished compiling its flattened netlist after 35 minutes.

.. list-table::
   :header-rows: 1
   :widths: 14 20 30 36

   * - Module
     - Signal
     - Chosen by
     - Fix
   * - ``ilm_top``
     - ``ce_ready`` and the lane valids
     - ``ce_beat.lane``, an entry of the output FIFO of ``ilm_io_ce``
     - ``ilm_io_ce`` keeps the lane of the head beat in a reset register, which ``ilm_io`` sends as ``ce_lane``. The lane proof shows it equal to the reference lane in every cycle, with or without a beat.
   * - ``ilm_qr_route``
     - ``lane_ready``
     - the kind and direction of the head word, an entry of the result FIFO of ``ilm_qr_out``
     - The lane in turn sees the route's own take as its ready, which is low without a word on offer.
   * - ``ilm_order``
     - ``qr_ready``
     - ``qr_word.kind``, held in the route's skid buffer
     - ``qr_ready`` is low while ``qr_valid`` is low.
   * - ``ilm_llr``
     - ``ctl_silent``, a pipeline with reset
     - ``issue_list`` and ``issue_active``, registers without reset
     - A stage is set only with ``issue_valid``, so the pipeline stays known. Every use was already under ``write_phase``.

The ``ilm_qr_route`` and ``ilm_order`` cases were found by reading, and the Yosys run confirmed the second: on the earlier RTL ``qr_ready`` stayed unknown in every cycle, and with the fix it is known from the release of reset on. The first Icarus run of ``ilm_top`` found the ``ilm_llr`` case. In the second no reset flop was unknown, and the handshake-named wires that were unknown were all data read under a valid: FIFO entries and the fields listed below. Each fix changes its signal only in cycles without a valid word, so every transfer keeps its cycle, and ``make test-top`` passes all 87 cases with them. With the fixes ``make gate-reset-rtl`` passes for the nine units other than ``ilm_order``. It was not run to an end for ``ilm_order``, because Icarus had not compiled that flattened netlist after 35 minutes.

Uses that were read and left as they are: ``ilm_rsqrt`` routes its response valid by the ``owner`` field of its pipeline, which has no reset, but each bit is the stage valid and a match of ``owner``, so it is low without a response. Data fields that are named like valids (``tag.next_valid`` at the caches, ``src_valid`` in ``ilm_prec_scale``, ``select_valid`` in ``ilm_order_sort``) are read only under ``arrive`` or inside a job that has loaded them. The pops of ``ilm_qr_scale``, the merge of ``ilm_ws_merge``, the admission of ``ilm_io_admit`` and the credit return of ``ilm_io_llr`` read head fields only under the head's valid.

Cover points
------------

The harness and the model count named cover points through ``cover_hit`` (``dv/tb/cover.cpp``). A run with ``ILM_COVER_FILE`` set writes one line per point it reached, the name and its count, to that file when the process exits. ``dv/tests/cases/cover_points.txt`` lists every point that the tests must reach, one per line with its meaning. A point is counted where the model or the harness decides the event, never where a test only attempts it. Points of the weight kernels count only inside a job that the model runs in lockstep with the block, so a test that calls a kernel for its own reference check adds nothing.

.. list-table::
   :header-rows: 1
   :widths: 30 45 25

   * - Points
     - Counted when
     - Tests that reach them
   * - ``malformed_layers``, ``malformed_mod``, ``malformed_mode``, ``malformed_list``, ``malformed_range``, ``malformed_align``, ``malformed_overlap``, ``malformed_cosched``, ``malformed_layer_sum``, ``malformed_symmap``, ``malformed_group``
     - The model drops a descriptor for that MALFORMED reason at COMMIT, or refuses the commit for its symbol map or group size.
     - ``malformed_descriptors``, ``malformed_page``, ``dl_malformed``, ``event_two_drops``
   * - ``framing_`` followed by the cause in lower case, for the fifteen FRAMING causes (``framing_unmatched`` to ``framing_dl_timeout``)
     - The model raises the cause.
     - ``estimate_framing``, ``data_framing``, ``idle_timeout_boundary``, ``dl_framing``, ``dl_estimate_framing``
   * - ``irq_late_job_raised``, ``irq_late_job_masked``, ``irq_late_job_cleared``, and the same for ``overflow``, ``malformed`` and ``framing``
     - Raised: an ``IRQ_STATUS`` read shows the bit with its enable bit set and ``irq`` high. Masked: a read shows the bit with its enable bit clear. Cleared: a read showed the bit set, a 1 was then written to it, and the next read shows it clear.
     - ``interrupts_w1c``, ``late_job``, ``pages_and_commit``, ``dl_late_change``, ``random_faults_*``
   * - ``counter_sfa_sat``, ``counter_llr_clip``, ``counter_tx_clip``, ``counter_weight_sat``, ``counter_detect_sat``
     - The harness reads a nonzero count that equals the model's.
     - ``full_scale``, ``detect_corners``, ``dl_counters``, ``dl_full_scale``, ``detect_modes``
   * - ``mode_lmmse_layers_1`` to ``mode_lmmse_layers_8``, the same for ``df`` and ``chase``, ``mode_lmmse_qpsk`` to ``mode_lmmse_256qam`` and the same for ``df`` and ``chase``, ``chase_list_one``, ``chase_list_two_to_four``, ``chase_list_five_to_seven``, ``chase_list_eight``
     - The model detects the first vector of an allocation group that is not erased, in that mode with that layer count, modulation or list size. Layer counts 5 to 8 exist only at the reference configuration.
     - ``detect_modes``, ``detect_weight_order``, ``list_one_equals_df``, and ``ref_mode_layers`` (``make test-top-ref``) for five to eight layers
   * - ``tie_qr_sort_ul``, ``tie_qr_sort_dl``, ``tie_post_sort``, ``tie_selection``
     - A step of the sorted QR of a job with nonzero estimates, or of the post-sort, picks a column whose norm another remaining column equals. For the selection, another candidate list layer has the least metric too.
     - ``tied_norms``, ``dl_tied_norms``, ``tied_post_sort_df``, ``tied_post_sort_chase``, ``detect_modes``
   * - ``short_group_1``
     - The model runs the job of a last group of one PRB with a group size of 2 or 4.
     - ``ref_groups`` (``make test-top-ref``)
   * - ``swap_held_by_pending_jobs``, ``swap_held_by_uplink``, ``swap_held_by_downlink``
     - While a slot is active, exactly one of the three swap conditions held the swap back, and the swap then took place. The model has no job timing, so it counts the pending slot's jobs as outstanding while its estimates are still arriving.
     - ``back_to_back``, ``data_framing``, ``dl_consecutive_scales``, ``dl_sos_at_swap_without_downlink``
   * - ``ce_walk_cut_by_newer_tag``
     - A block with a newer tag ends the pending slot's walk before all of its PRBs are loaded.
     - ``estimate_framing``
   * - ``reset_ce_idle``, ``reset_ce_between_blocks``, ``reset_ce_mid_block``, and ``reset_rx_`` and ``reset_dl_`` followed by ``idle``, ``held``, ``wait_sos``, ``symbol_start``, ``in_symbol``, ``discard`` or ``finished``
     - ``rst_n`` falls with the port in that state, as the model sees it, or for a block in mid-transfer on ``s_axis_ce`` as the harness sees it. The reset at the start of every test is not counted.
     - ``reset_ports_*``, ``reset_traffic``, ``dl_reset_mid_symbol``, ``reset_port_states``, ``random_faults_*``
   * - ``port_ce_256``, ``port_rx_256``, ``port_dl_256``, ``port_tx_256``, ``port_llr_128``, and ``port_ce_512``, ``port_rx_512``, ``port_dl_512``, ``port_tx_512``, ``port_llr_256``
     - The harness sees the first transfer of the port in a run, at the width of the build.
     - Any test with traffic on the port. The 512-bit and 256-bit LLR points need ``make test-top-wide``.
   * - ``mode_lmmse_layers_16``, ``mode_df_layers_16``, ``mode_chase_layers_16``
     - As for the other layer counts, at 16 layers.
     - ``wide_cosched_two_ues``, ``wide_cosched_four_ues``, ``wide_cosched_sixteen_ues``
   * - ``llr_vector_sixteen_beats``
     - Each of sixteen co-scheduled 1-layer 256QAM UEs has delivered a full 32-LLR beat (see Wide configuration).
     - ``wide_llr_packing``
   * - ``qr_four_lanes_in_turn``
     - Four consecutive one-PRB estimate blocks of one slot end within 800 cycles of each other in a build with four QR lanes.
     - ``wide_cosched_two_ues``, ``wide_framing_backpressure``

A short last group of 2 or 3 PRBs cannot occur and is not in the list. The reference configuration's 273 PRBs leave a last group of one PRB for group sizes 2 and 4, and the implementation configuration's 24 PRBs divide by every group size.

``make coverage`` adds up the files of every test run and fails on a point of the list with no hit (see Code coverage). In one ``make test-top`` run with the coverage build, whose cover files ``dv/cover/report.py`` checked outside ``make coverage``, every point of the list was reached except the thirteen marked for the reference configuration. Those are set up by ``ref_mode_layers`` and ``ref_groups`` in ``make test-top-ref``, and one run of these two tests with the counting harness (``make test-top-ref TB_ONLY='(ref_mode_layers|ref_groups)'``) passed and reached each of the thirteen.

The line and branch counts of ``make test-top`` alone, from one run of its 82 tests with the coverage build, merged with ``verilator_coverage`` and checked with ``dv/cover/report.py`` outside ``make coverage``, are below. The unit benches and ``make test-top-ref`` were not part of this run.

.. list-table::
   :header-rows: 1
   :widths: 30 25 20 25

   * - Unit
     - Line and branch points
     - Hit (%)
     - Excluded
   * - ``common``
     - 113
     - 100.0
     - 0
   * - ``ilm_chase``
     - 293
     - 92.8
     - 0
   * - ``ilm_io``
     - 435
     - 96.1
     - 0
   * - ``ilm_llr``
     - 191
     - 96.3
     - 0
   * - ``ilm_order``
     - 1254
     - 93.9
     - 0
   * - ``ilm_prec``
     - 380
     - 95.8
     - 0
   * - ``ilm_qr``
     - 447
     - 96.6
     - 0
   * - ``ilm_regs``
     - 111
     - 98.2
     - 0
   * - ``ilm_sched``
     - 205
     - 100.0
     - 0
   * - ``ilm_sfa``
     - 159
     - 96.9
     - 0
   * - ``ilm_top``
     - 1101
     - 100.0
     - 0
   * - ``ilm_wstore``
     - 50
     - 100.0
     - 0

Verilator counts no ``return`` inside a function, so the arms of a case that returns from a function read as never hit even where the function is called on every cycle. This lowers the figures of ``ilm_chase``, ``ilm_llr`` and others, whose level and sign functions have that form. ``ilm_wstore`` decodes its regions from constant tables, which have no such arms.

Directed cases
--------------

The cases below are set up by the named tests, which check their outcome. They are not counted as cover points.

.. list-table::
   :header-rows: 1
   :widths: 40 40 20

   * - Case
     - Tests
     - Target
   * - Every uplink FRAMING cause (UNMATCHED, STALE, MISSING, LENGTH, NO_SOS, EARLY_SOS, INDEX, SHORT, LONG, TIMEOUT)
     - ``estimate_framing``, ``data_framing``, ``idle_timeout_boundary``, ``event_framing_both_ports``
     - ``make test-top``
   * - Every downlink FRAMING cause
     - ``dl_framing``, ``dl_estimate_framing``
     - ``make test-top``
   * - Every MALFORMED reason, uplink and downlink
     - ``malformed_descriptors``, ``malformed_page``, ``dl_malformed``
     - ``make test-top``
   * - Each interrupt raised, cleared, and cleared in the cycle it is raised
     - ``interrupts_w1c``, ``event_irq_clear_at_raise``
     - ``make test-top``
   * - No write page: PSLVERR on page writes, COMMIT refused with OVERFLOW
     - ``pages_and_commit``
     - ``make test-top``
   * - COMMIT completing in the cycle of a swap
     - ``event_commit_at_swap``
     - ``make test-top``
   * - A job retiring in the cycle the deadline count is reached, DEADLINE written while counting
     - ``event_retire_at_deadline``, ``event_deadline_write``, ``late_job``
     - ``make test-top``
   * - Saturation counters counting, saturating and cleared by a write
     - ``full_scale``, ``event_counter_write``, ``dl_counters``, ``dl_full_scale``
     - ``make test-top``
   * - Every mode with every layer count, modulation and list size
     - ``detect_modes``
     - ``make test-top``
   * - Group sizes 1, 2 and 4
     - ``reset_traffic``, ``detect_late_mode_change``
     - ``make test-top``
   * - A short last group, which only the reference configuration's 273 PRBs have
     - ``ref_groups``
     - ``make test-top-ref``
   * - Sixteen UEs, partial last LLR beats
     - ``sixteen_ue_partial_beats``
     - ``make test-top``
   * - LLR FIFO full under decoder backpressure
     - ``eight_ue_backpressure``, ``reset_ports_*``
     - ``make test-top``
   * - Power limit with ``beta < 1`` and ``beta = 1``
     - ``dl_power_limit``
     - ``make test-top``
   * - Mixed slot with both directions
     - ``special_mixed_slot``, ``malformed_page``
     - ``make test-top``
   * - A start of slot waiting on ``s_axis_dl`` as a slot without downlink symbols (uplink symbols only, or none) becomes active. The port must stay closed until the next downlink slot is active, which then takes the beat as its first.
     - ``dl_sos_at_swap_without_downlink``
     - ``make test-top``
   * - Erased vectors and zero-filled symbols
     - ``data_framing``
     - ``make test-top``
   * - The extra beats of a long estimate block held back until its slot is ACTIVE and no page is PENDING, then trimmed
     - ``estimate_trim_after_swap``
     - ``make test-top``
   * - Symbol indices 14 and 15 on both data ports, with the start of slot and inside the slot
     - ``data_index_past_map``, ``dl_index_past_map``
     - ``make test-top``
   * - SIGMA of zero, below the range
     - ``sigma_range``
     - ``make test-top``

Randomized traffic
------------------

``random_traffic_N_label`` runs N slots from its seed, committed in batches of one to three. Each slot is uplink, downlink, mixed, a special slot committed as two slots, a slot with jobs but no symbols, or an empty slot. Every field the descriptors and slot registers allow is drawn at random within its legal range, and about one slot in twelve also carries a descriptor that COMMIT drops with a MALFORMED reason. Estimates arrive before the commit, on time, late or with a pause in mid-slot. Every stream port sees random gaps and backpressure. During traffic the test reads registers whose values are known, bounds the counters from the model and checks STATUS for consistency, and it resets the block now and then in mid-slot and tries a COMMIT with no free page.

Every output beat is compared with the model, and the model's own errors end the test in the cycle they occur. After each batch has drained, STATUS, PAGE_TAGS, LAST_TAG, IRQ_STATUS, FRAMING_INFO, LATE_TAG, MAL_INFO and the five counters are compared with the model and cleared. The slot count is part of the case name, and ``+slots=N`` overrides it in local runs.

``random_faults_N_label`` adds faults to the same traffic from a seed stream of its own. Resets land in the middle of an estimate block and while a start-of-slot beat is held at ``s_axis_rx`` or ``s_axis_dl``. The data ports see early and missing ``tlast``, symbols out of order, a repeated ``sos`` and idle gaps longer than a nonzero IDLE_TIMEOUT, and the test requires the FRAMING cause of each injected fault among the model's events besides the beat-for-beat comparison. COMMIT with no free page is also tried while the pending slot's estimates are held back.

Both tests check LATE_JOB and LATE_TAG for every slot with estimates. The model has no job timing, so it bounds instead the cycles from a slot's last accepted estimate beat to the retirement of its last job (``ilm::retire_bound``), from the specification's limits. Every job of the slot takes at most 200 cycles of the two QR lanes (400 per job and lane) and 200 of the order unit or the precoder. The last job adds 800 cycles for the two load buffers of its lane, 2,000 for the ten jobs that the order unit holds between capture and filter, and 200 for its store write. A slot of ``J`` jobs therefore retires within ``400 J + 3,000`` cycles of its last estimate beat, and never before that beat. Each seed runs one of three DEADLINE styles:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Style
     - DEADLINE and expected LATE_JOB
   * - Tight (30 % of seeds)
     - 1 to 8 cycles. Every slot with estimates is late, because no job retires within the 10-cycle latency of the reciprocal square root after its last estimate beat.
   * - Largest
     - ``0xFFFFFF``. No slot is late.
   * - Timed (half of the other seeds)
     - Each slot is drawn late or on time. A late slot has the estimate port held from its first estimate beat, gets a DEADLINE 20 to 3,000 cycles above its running count, and has its last beat released only 58 to 808 cycles after the count passed that value. Once the count has passed, DEADLINE is raised to a value drawn once per seed between 400,000 and ``0xFFFFFF``, which is also its value at the start. An on-time slot gets, after its last estimate beat, a DEADLINE of its estimate span plus the bound plus 8 to 3,008 cycles. Every value is written above the running count.

At each check the test classifies every slot from the accept cycles of its estimate beats and the cycles of the DEADLINE writes, taking either value as possible while a write is under way and keeping a margin of 8 cycles. A slot is late for certain when its count passed DEADLINE before its last estimate beat, and on time for certain when DEADLINE stays above the count from its first beat to the end of its window. The window ends at the bound or at the next slot's first estimate beat, which the block takes only after the swap. A slot that is neither fails the test as a test error. IRQ_STATUS.LATE_JOB must then be set exactly when a slot since the last check was late, and LATE_TAG must name the last late slot. The DEADLINE draws come from a stream of their own, so a seed that does not take the timed style runs as it did before the style was added. A local sweep of 300 seeds (150 of ``random_traffic_8`` and 150 of ``random_faults_8``) passed with this check. 105 of them took the timed style, with 339 slots late and 439 on time.

The cases in ``dv/tests/cases/top_impl.txt`` are seeds from a local sweep of 400 seeds (300 of 8 slots, 100 of 16). The sweep found two faults of ``s_axis_rx`` between slots, both fixed: a start-of-slot beat lost when a slot with no uplink symbols became active, and an early start-of-slot beat of a mixed slot that the model took as data. ``random_traffic_2_held_sos``, ``random_traffic_3_shifted_llr`` and ``random_traffic_1_mixed_early_rx`` keep their shortest seeds.

Code coverage
-------------

Every Verilator build of ``make test`` counts lines, branch arms and cover properties (``--coverage-line --coverage-user``), and every test run writes its own counts and the names of the cover points it hit under ``build/coverage``. ``make coverage`` runs the tests, merges the counts of every unit and top-level test run and reports them per unit. The check fails when a unit has less than 90 % of its line and branch points hit, or when a point listed in ``dv/tests/cases/cover_points.txt`` has no hit, either from the harness's ``cover_hit`` or from an SV cover property of the same name (with dots written as underscores). A unit or cover point listed in ``dv/tests/known_issues.txt`` under the target ``coverage`` is reported and does not fail the check. A point that no stimulus can reach is excluded by file and line in ``dv/cover/exclusions.txt``, with its reason, and an exclusion that matches no point fails the check.

A point counts once per source location, so it is hit when any instance in any configuration or bench hit it. Each RTL file is attributed to a group:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Group
     - Files
   * - ``common``
     - ``ilm_pkg``, ``ilm_skid``, ``ilm_fifo``, ``ilm_ram_sp``, ``ilm_ram_1r1w``, ``ilm_coef_entries``, ``ilm_coef_cache``, ``ilm_refill_observer``
   * - ``ilm_top``
     - ``ilm_top``, ``ilm_rst_sync``, ``ilm_rsqrt``, ``ilm_rsqrt_table``, ``ilm_qr_route``, ``ilm_ws_merge``
   * - each other unit
     - the unit's own file and every file whose name begins with the unit's name and an underscore (``ilm_io_frame`` belongs to ``ilm_io``)

The report is ``build/coverage/report/report.md``. The points not hit are listed per group in ``build/coverage/report/GROUP.txt``, and ``build/coverage/report/annotated`` holds the annotated sources.

The figures of the ``make coverage`` run of a four-core ``.ci/run`` of the final tree, over every unit and top-level test, with no exclusions, are below. The same run hit every one of the 109 cover points of ``dv/tests/cases/cover_points.txt``.

.. list-table::
   :header-rows: 1
   :widths: 30 25 20 25

   * - Group
     - Line and branch points
     - Hit
     - Hit (%)
   * - ``common``
     - 127
     - 127
     - 100.0
   * - ``ilm_chase``
     - 293
     - 276
     - 94.2
   * - ``ilm_io``
     - 450
     - 442
     - 98.2
   * - ``ilm_llr``
     - 191
     - 184
     - 96.3
   * - ``ilm_order``
     - 1,805
     - 1,746
     - 96.7
   * - ``ilm_prec``
     - 381
     - 373
     - 97.9
   * - ``ilm_qr``
     - 456
     - 444
     - 97.4
   * - ``ilm_regs``
     - 111
     - 109
     - 98.2
   * - ``ilm_sched``
     - 205
     - 205
     - 100.0
   * - ``ilm_sfa``
     - 168
     - 164
     - 97.6
   * - ``ilm_top``
     - 1,102
     - 1,102
     - 100.0
   * - ``ilm_wstore``
     - 50
     - 50
     - 100.0

Toggle coverage is not counted, because in one hand-run build of the list-detector bench at the implementation configuration (seed 4) it made the compile 1.7 times and the run 5 times as long as without coverage, against 1.2 and 1.6 times for the line and cover-property counts. A build from clean with ``COVERAGE_FLAGS=--coverage`` adds the toggle counts, which the report gives per group without a limit. The simulations of the formal properties (``make formal``) are built without coverage and are not counted.

Gaps
----

* Toggle coverage is not measured in CI (see Code coverage).
* ``make test-top-init`` compares three initial states for the 12 cases of ``dv/tests/cases/top_init.txt`` only, to keep its run time near two minutes. Every other top-level case runs from the one initial state that its seed gives, which shows that it passes from that state but not that its outputs are unchanged from others. ``make test-top-sweep`` runs further initial states outside CI and checks that each run passes, not that its outputs are unchanged.
* The model has no job timing, so ``swap_held_by_pending_jobs`` counts a swap held back while the pending slot's estimates are still arriving, not while its jobs compute.
* No unit test of ``ilm_order`` sets up post-sort ties. They are set up at the top level only.
* The specification gives only the earliest cycle in which a stream port can take its first beat after reset, so no test checks the cycle of that transfer.
* The accuracy targets are measured on the bit-accurate model, which the top-level tests compare with the RTL beat for beat, and not on the RTL itself.
* The reset tests and the corner tests added for the downlink and the post-sort run at the implementation configuration only.
* The randomized tests cannot make a short last group, because the implementation configuration's 24 PRBs divide by every group size.
* The randomized tests keep DEADLINE clear of every slot's retirement window, so they do not show the cycle in which LATE_JOB is raised, which only ``event_retire_at_deadline`` and ``late_job`` check. The upper end of the window is a bound from the specification's job limits, so a weight engine slower than those limits could raise LATE_JOB on a slot that the tests take as on time and fail them. DEADLINE is never written below a count in progress, which the specification does not cover.
* ``random_faults_*`` closes a start of slot still held at the end of a batch with a recovery slot ended by the idle timeout, moves the tags by 130 empty commits after every reset, skips the cause check in batches cut by a reset or closed by a timeout it did not inject, and checks only the presence of each FRAMING cause. It never drops the ``tlast`` of a slot's last symbol, whose outcome the specification does not state.
* ``dl_sos_at_swap_without_downlink`` finds the cycles in which the slot without downlink symbols is active by reading ``STATUS`` back to back, one read every three cycles. A beat taken in the last cycles of that slot, after the last read that saw it active, is not told apart from one taken at the next swap.
