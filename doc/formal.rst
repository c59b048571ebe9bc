Formal proofs of bank handover and job retirement
==================================================

The weight-bank handover and the retirement of weight jobs are proved with SymbiYosys on the scheduler (``ilm_sched`` with ``ilm_sched_commit``) and the weight store (``ilm_wstore``), and the order in which QR results leave the two lanes is proved on ``ilm_qr_route``. The estimate walk of ``ilm_io_ce`` is proved to hand jobs to the QR lanes in turn, ``ilm_order`` is proved to write jobs to the weight store in the order it took their headers, and the local rules behind the refill drain are proved on the two coefficient caches and the framing walk. The scheduler and the weight store are wired as in ``ilm_top`` inside ``ilm_formal_bench``, at a configuration of 8 ports, 2 layers and 4 PRBs (``FormalCfg``). Counter and field widths are those of the package and do not shrink with the configuration. The handover and retirement proofs are wrapper modules that instantiate the bench and add their own reference counters and properties. The route and lane proofs are described after the retirement properties.

Every property is written twice in its wrapper. Under ``FORMAL`` it is a clocked ``assert property`` of one expression, which Yosys reads. Otherwise it is a concurrent assertion with ``disable iff (!rst_n)``, which runs in a Verilator simulation of the same wrapper along with the units' own assertions. The refill proofs are the exception. Their rules are concurrent assertions of the units, and their wrappers hold only the clocked twins.

Environment
-----------

The units see the rest of the block through ``ilm_formal_env``, which is driven by one free stimulus word per cycle. It behaves as the neighbouring units are specified to behave, and it is built from registers rather than assumptions, so the same code serves the proof and the simulation. The only assumption is that ``rst_n`` is low in the first step.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Interface
     - Model
   * - ``commit_req``
     - As ``ilm_regs`` issues it. The pulse is registered from a free request bit, so the earliest one comes in the second cycle out of reset, and the next one can follow three cycles after ``commit_done``.
   * - ``desc_rd_data``, ``page_cfg``
     - Any value in every cycle. Three quarters of the values are folded into legal ranges so that simulated commits succeed, and the rest are passed through unchanged.
   * - ``ce_first_beat``
     - At most once per pending slot that has jobs, never in a swap cycle.
   * - Weight-store writes
     - The pending slot's jobs in sequence order from 0, each a run of words with one ``seq`` that ends with ``last``, with gaps anywhere. Writes may start in the cycle after a swap.
   * - Refill requests
     - Any group, from either reader, for a region of that reader's own store (filter or precoder for the combiner, feedback or record for the list detector), held until taken, and raised only while an active slot runs.
   * - ``active_done``
     - High after reset and low from the cycle after a swap. It rises when the active slot finishes, which is allowed only while no refill is requested or streaming.

Properties
----------

The rules are those of the interface specification (Bank swap). ``ref_bank`` is the wrapper's own copy of the active bank, which starts at bank 0 and toggles at every swap.

.. list-table:: Handover (``ilm_formal_handover``)
   :header-rows: 1
   :widths: 35 65

   * - Assertion
     - Rule
   * - ``no_active_write``
     - No bank RAM write of either store goes to ``ref_bank``.
   * - ``no_pending_read``
     - No bank RAM read of either store goes to the bank that is not ``ref_bank``.
   * - ``response_bank``
     - Every response word of either read port comes from ``ref_bank``, so no read stream crosses a swap.
   * - ``swap_rule``
     - ``swap`` is high exactly in the cycles in which a slot is pending, all of its jobs have retired, and no slot is active or ``active_done`` is high.
   * - ``page_roles``
     - A page is pending exactly while successful commits outnumber swaps, and a page is active from the first swap on.
   * - ``commit_order``
     - The slot that becomes active at the n-th swap carries tag n modulo 256, so slots become active in commit order. The bench never writes ``NEXT_TAG``.
   * - ``page_freed``
     - ``page_clear`` names the old active page in a swap cycle and is zero otherwise.
   * - ``bookkeeping``
     - The reference counters agree with the scheduler's bank, page roles, retire count and next tag.

.. list-table:: Retirement (``ilm_formal_order``)
   :header-rows: 1
   :widths: 35 65

   * - Assertion
     - Rule
   * - ``sequence``
     - Each retirement carries the sequence number of the jobs retired so far in the slot, and that number is below the slot's job count.
   * - ``complete``
     - Retirements never outnumber the jobs whose last word was accepted, and a job retires within two cycles of its last word, so no job is lost or retired twice.
   * - ``before_swap``
     - At a swap every job of the pending slot has been accepted and retired.
   * - ``bookkeeping``
     - The reference counters agree with the scheduler's retire count, the environment's job count and the write pipeline.

The route proof (``ilm_formal_route``) wraps ``ilm_qr_route`` alone, at ``FormalRouteCfg`` (two lanes), with a small result word that carries the fields the route reads (``kind``, the header's ``seq``, ``tag`` and ``dir``, ``last``) and, for the checks, the job's dispatch number (3 bits), the word's index in its job and the job's direction on every word. A dispatcher in the wrapper issues jobs in sequence order, one to four words each, with a free direction, alternately to two lane models from lane 0, as ``ilm_io`` assigns them, and starts a new slot (next tag, sequence from 0) at any time. Each lane model holds up to two jobs, offers its words in order at any time and holds a word until it is taken. Both output ports stall freely. ``route3.sby`` and ``route4.sby`` prove the same assertions with three and four lane models, as the wide configuration has four lanes.

.. list-table:: Route (``ilm_formal_route``)
   :header-rows: 1
   :widths: 35 65

   * - Assertion
     - Rule
   * - ``take_order``
     - Every word the route takes from a lane is the next word of the next job in dispatch order, so jobs leave the lanes whole and in sequence order.
   * - ``ul_order``, ``dl_order``
     - Every word delivered on a port is the oldest word that the route took for that port's direction and has not yet delivered.
   * - ``held``
     - At most two words are in flight per port, and a port is valid exactly while one is, so no word is lost, duplicated or sent to the other port.
   * - ``lanes``, ``turn``, ``skids``
     - Lemmas that relate the lane models, the route's turn and current direction, and its skid buffers to the reference.

The lane proof (``ilm_formal_lanes``) wraps ``ilm_io_ce`` alone at ``FormalRouteCfg``. The estimate port, the pending slot and configuration, the allocation entry and ``ce_ready`` are free, under three rules. An estimate beat is held until it is taken, the pending slot changes only in a cycle in which the walk is idle and does not restart, and every allocation has 1 or 2 layers, as the scheduler's descriptor checks give it. Most slots, allocations and block headers are folded into a few PRBs and two tags so that simulated walks end, and one stimulus in four passes them unchanged. A second walk of three lanes runs beside the first on the same stimulus, in lockstep, and is checked by the same rule.

.. list-table:: Lanes (``ilm_formal_lanes``)
   :header-rows: 1
   :widths: 35 65

   * - Assertion
     - Rule
   * - ``turn``
     - Every beat offered to the QR lanes carries the lane of a reference counter, which is 0 after reset and moves on with the last beat of each job. Each job therefore goes whole to one lane, and jobs alternate between the lanes from lane 0. The reset lane output ``ce_lane``, by which ``ilm_top`` selects ``ce_ready`` and the lane valids, equals the counter in every cycle, whether or not a beat is offered.

The proofs of the scheduler and weight store also carry the lemmas of ``ilm_formal_bench`` (``pages``, ``write_page``, ``engine``, ``writes``, ``reads`` and ``tags``). They relate the page states, the commit engine, the write pipeline, the read stream and the slot tags, and they make the properties inductive. They are proved, not assumed.

Write order of the order unit
-----------------------------

The write-order proof (``ilm_formal_write``) wraps ``ilm_order`` at ``FormalOrderCfg``: 8 ports, 4 layers and one lane in every step. The PRB count does not reach ``ilm_order``. A source in the wrapper sends whole jobs as ``ilm_qr_out`` does (a header, one R row per layer, then the eight Q rows, each word held until it is taken). Every header field is free except the layer count, which is 1 to 4. The weight-store port stalls freely. The source is built from registers and adds no assumption.

The write order depends on how the five steps hand jobs on, not on what they compute. ``write.sby`` therefore reads every step and cuts all of its outputs (``cutpoint``), so that each step output is free in every cycle, and constrains each step only by a contract over its own ports. The contract of each step is proved on its RTL by its own proof, ``step_<step>.sby``.

The contract (``ilm_formal_step``) tracks the jobs a step holds from its handshakes alone. A step takes a job when its input is taken (the fill when it takes a header word) and gives it up when its token is taken. The filter gives up a job when the weight store takes a word with ``last``. The contract keeps the sequence number of each job and the token fields that the step passes on, as they were taken.

.. list-table:: Step contract (``ilm_formal_step``)
   :header-rows: 1
   :widths: 20 80

   * - Property
     - Rule
   * - ``ready``
     - The step is ready for a job only while it holds fewer jobs than its limit, not counting a job it gives up in the same cycle. The limit is one job, and for the filter the depth of its output queue plus two (3 here).
   * - ``valid``
     - A token is offered only while the step holds a job, with the sequence number of that job and every field that the step does not set as it was taken. The front sets ``row_h`` and ``row_mu``, the selection ``first_valid`` and ``first``, and the post-sort ``pivot`` and the row, weight and feedback fields. The fill passes the header's job record. Every word of the filter carries the sequence number of its oldest job.
   * - ``stable``
     - A stalled output stays valid and unchanged until it is taken. This covers the whole token of the fill and the selection and the whole word of the filter, but only the passed fields of the front and the post-sort (see Limits).

The filter computes one job while it issues the words of the job before, and its output queue can still hold words of earlier jobs. The limit of one job per queue entry beyond those two lets its proof do without counting words.

A second contract (``ilm_formal_slot``) covers the shared RAMs. A step reads or writes a RAM only while it holds a job, and only within the slot of its newest job, which is the number of jobs the step took before it, modulo the RAM's slot count. In ``write.sby`` these modules only count jobs.

.. list-table:: Write order (``ilm_formal_write``, ``write.sby``)
   :header-rows: 1
   :widths: 20 80

   * - Assertion
     - Rule
   * - ``order``
     - Every word written to the weight store carries the sequence number of the oldest job whose header was taken and whose last word has not been written. The wrapper keeps these numbers in a reference queue of 16, pushed at each header take and popped at each last word.
   * - ``steps``
     - Lemma. The jobs held by the filter (oldest first), the post-sort, the selection, the front and the fill are the jobs of the reference queue, in its order, and the queue holds no others.
   * - ``slots``
     - For every shared RAM, the writer's slot counter leads the reader's by the jobs held from the writer to the step before the reader, modulo the slot count, so both use the same slot for the same job.
   * - ``rams``
     - A RAM is written only while the jobs from its writer to the newest job of its reader are no more than its slots. With the slot contracts, no slot is written while a job that still reads it owns it.

``write.sby`` assumes the 15 step contracts and proves the four assertions by k-induction with k = 2.

``formal/order_sby.py`` writes ``write.sby`` and the step proofs from the list of order files, and their make targets fail if a step file has been added or removed since it last ran. Each step proof reads the same wrapper with ``ILM_FORMAL_STEPS`` and ``ILM_FORMAL_STEP_<STEP>`` defined. The other four steps are read and all their outputs cut, because the slang front end of Yosys cannot make a module with a type parameter a black box, so every input of the step under proof is free in every cycle, except that the fill sees the source. Only the step's own contracts and lemmas are asserted. The RAMs and the rsqrt table are black boxes in every proof, and each proof cuts the step's arithmetic as follows. A cut signal or black box covers every value the real one could give.

.. list-table:: Step proofs
   :header-rows: 1
   :widths: 14 46 40

   * - Proof
     - Cut
     - Lemma (``<step>_state``)
   * - ``step_fill.sby``
     - Gram multipliers (``ilm_order_mult``)
     - The fill holds a job exactly outside its header state, its token holds the header's job record, its RAM bases follow its slot counters, and its row and port counters match the source. ``fill_progress`` (an assertion, with its own lemma) bounds the time from the last Q word to the token.
   * - ``step_front.sby``
     - Every submodule (``ilm_order_front_*``) and the finish (``done``)
     - The front holds a job exactly outside its idle state and is valid in its output state, and its token keeps the passed fields.
   * - ``step_select.sby``
     - Every submodule (``ilm_order_select_*``)
     - As the front, and the Psi rows it loads lie in its slot.
   * - ``step_sort.sby``
     - Every submodule (``ilm_order_sort_*``) and the last-row finish (``last_row_done``)
     - As the front.
   * - ``step_filter.sby``
     - The multipliers (``ilm_order_mult``) and the bit search (``ilm_order_filter_msb``). Phi, eta and the word output stay.
     - The jobs with words in the output queue, the job being issued and the job being computed are the contract's jobs in order. The words in flight match the queue credit, no word follows a job's last word, and phi and eta read only for the job being computed and finish it once.

``fill_progress`` states that the fill offers a job's token at most P + L + 3 cycles after it takes the job's last Q word, where P is the number of Gram phases per Q word, ceil(L (L + 1) / 2 / lanes), for the configuration's L (17 cycles here). It is the only progress bound proved. The other steps finish a job when their cut datapaths say so, so their proofs cannot bound it.

The proofs of the front, the selection, the post-sort and the filter assume that their input token carries 1 to 4 layers (``<step>_layers`` of the step before), and each proof except the filter's asserts the same of its output. The chain starts at the fill, whose source sends 1 to 4 layers, and has no cycle. The slot contracts are proved for the fill (writes of q and of the shared r and gram RAM), the selection (reads of psi) and the filter (reads of q, stage and xi). The front and the post-sort take their RAM addresses from the datapaths that their proofs cut, so their slot contracts are checked in simulation only. The step proofs are unbounded by k-induction with k = 4, and k = 6 for the filter (``smtbmc yices``).

In simulation the wrapper runs the real ``ilm_order``, with every step, the multipliers and the RAMs, from the same source with headers folded to legal values (1 to 4 layers, the three modes, list sizes 1 to 8, a permuted layer order). Three headers in four also get small exponents and a nonzero noise level, so that about four jobs in five run the steps' arithmetic rather than the singular path. Every contract and lemma is asserted there on the real steps, with the write-order assertions and the unit's own assertions.

Refill drain
------------

The bank swap takes ``active_done`` as proof that neither coefficient cache has a refill of the active slot outstanding (``ilm_top_done_drained``). A proof of the whole path from reset is out of reach (see Assumptions), so the rule is split into local rules of the units that produce the refill requests and the vectors behind them. Each local rule is a concurrent assertion at the end of its unit, so it runs in every top-level test. The two caches share their rules through ``ilm_refill_observer``, a simulation-only module that each of them instantiates. The rules of the two caches and of the framing walk are also proved, each on its own unit.

The rules use the following terms, counted at a cache's ports since its last flush (``swap`` of the cache, which is ``sfa_flush`` for the combiner's cache and ``swap`` for the list detector's).

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Term
     - Meaning
   * - opening vector
     - A vector that reaches the cache (``arrive``) as the first one since the flush, or with a group other than that of the vector before it.
   * - request
     - A prefetch, or an opening vector that names a next group other than its own. The group asked for last is that of the latest request.
   * - refilling
     - ``ws_req_valid`` is high, or an accepted request has not yet delivered its last word. This is the quantity that ``ilm_top_done_drained`` counts at the weight store.
   * - stale
     - The cache was refilling at its last flush and has not been idle since.

.. list-table:: Local rules
   :header-rows: 1
   :widths: 35 35 30

   * - Rule
     - Assertion in the RTL
     - Proof
   * - A cache is refilling only while a group has been asked for since the flush and the cache does not hold the group asked for last, or while it is stale.
     - ``ilm_refill_observer_drained``, in ``ilm_coef_cache`` and in ``ilm_chase_fill``
     - ``cache.sby``
   * - A group that a cache holds stays held until a flush, an opening vector of another group or, in the list detector, the prefetch of another group made when a group's first vector is admitted.
     - ``ilm_refill_observer_kept_0`` and ``_1``, in ``ilm_coef_cache`` and in ``ilm_chase_fill``
     - ``cache.sby``
   * - In each direction the slot's last allocated vector names no group but its own, and its group is the one the walk named last, by the prefetch or by an opening vector.
     - ``ilm_io_frame_last_named``
     - ``frame.sby``
   * - No allocated vector of the slot follows that vector.
     - ``ilm_io_frame_none_after_last``
     - ``frame.sby``
   * - A vector reaches a cache only for a group the cache holds.
     - ``ilm_coef_entries_arrive_cached``, ``ilm_sfa_group_cached``
     - none
   * - Each cache is prefetched at most once per flush, in no flush cycle and before any vector of the slot.
     - ``ilm_io_sfa_prefetch_first``, ``ilm_io_llr_prefetch_first``
     - none
   * - The first vector of a group is admitted only once both caches hold the group.
     - ``ilm_io_admit_cached``
     - none

The cache proof (``ilm_formal_cache``) runs ``ilm_coef_cache`` (2 filter and 2 precoder words, direction free) and ``ilm_chase_fill`` (2 feedback words, hold free) side by side, each with its own copy of ``ilm_formal_fill``. That environment is built from registers and has no assumptions. It flushes at any time, sends vectors only of groups the cache shows as held, with any next group, and sends one prefetch of any group at most, before the first vector after a flush. Its weight-store model answers each accepted request in order, from the next cycle on, with a stream of any length that ends with ``last``, so short streams are covered. Groups are 9 bits wide, as in the package. The lemmas ``entries`` tie the entry states, the current entry and the fill machine of ``ilm_coef_entries`` to the environment's counts.

The walk proof (``ilm_formal_frame``) runs three walks of ``ilm_io_frame`` side by side, each with its own copy of ``ilm_formal_walk``: the downlink and the uplink walk at ``FormalCfg`` (8 ports, 4 PRBs) and the uplink walk at ``FormalWideCfg`` (16 ports, so two beats per vector). The admission FIFOs are modelled as counters that are popped at any time. The slot and an allocation table of four entries are taken at a swap, which comes only while no symbol of a slot remains, and a slot can start only in the cycle after a swap. Entries are expanded as ``ilm_sched_commit`` expands them. The stream, ``wait_turn`` and the idle timeout (0 to 3 cycles) are free, and a beat can carry any symbol index from 0 to 15. The proof assumes the allocation rules of the commit checks. Every entry of the slot is in range, starts on a group boundary and is a whole number of groups long unless it ends at the last PRB, and the entries of each direction are in PRB order without overlap. The lemmas ``walk`` place the walk against the table and state which group the caches are to see next. The lemmas ``hold_index`` and ``hold_sos`` describe the beat parked in the walk's hold register. A beat parked by an INDEX fill has its start of slot cleared, names a symbol still to come and is the fill's target, or the expected symbol once the walk has returned to ``FRAME_HEAD``. A beat parked at a start of slot can carry any index, 14 and 15 among them, and waits only in ``FRAME_WAIT``, ``FRAME_SEEK`` or a closing fill. Both lemmas are twins of the walk's own assertions ``ilm_io_frame_hold_index`` and ``ilm_io_frame_hold_sos``, which run in every top-level test.

Both proofs are unbounded by k-induction with k = 4 (``smtbmc yices``). Their wrappers are read by Yosys only and have no simulation, because the rules they prove are the units' own assertions.

Composition
~~~~~~~~~~~

Take a cycle in which ``active_done`` is high. ``ul_done`` needs ``last_seen``, so the LLRs of the uplink vector marked ``last_of_slot`` have left ``ilm_llr``, and that vector has passed both caches (the first item taken on trust below). When it reached each cache, the group asked for last was its own (``last_named``) and the cache held it (arrival rule). After it, no allocated vector of the slot follows (``none_after_last``) and no prefetch comes before the next flush (prefetch rule), so there is no further request and the group stays held (``kept``). By ``drained`` the cache is then refilling only while stale. A slot without uplink vectors raises no uplink prefetch and no request at all.

A cache is stale only if it was refilling when it was flushed. The list detector's cache is flushed only by a swap, which needs ``active_done`` (``swap_rule``) or comes before the first slot, when nothing has been requested. By this same argument at the earlier swap it was not refilling then. The combiner's cache is also flushed at the end of the downlink part (``dl_finish``). The argument is the same there, applied to the downlink walk, since ``dl_finish`` comes after the last downlink vector was written to the transmit FIFO. Neither cache is therefore stale, and neither is refilling. The cache rules count exactly the handshakes that ``ilm_top`` counts, so ``ilm_top_done_drained`` follows.

The composition takes the following on trust.

* Every vector that ``ilm_io`` admits reaches the combiner's cache one cycle later and the list detector's cache later, in admission order, and none is lost or belongs to another slot. The requests a cache counts are then those that the walk counts. The last uplink vector leaves ``ilm_llr`` only after it reached both caches, and the last downlink vector is written to the transmit FIFO only after it reached the combiner's cache. These pipeline orders and latencies are not proved.
* The arrival, prefetch and admission rules are assertions in simulation only. The arrival rule itself rests on admission, on ``kept`` and on the pipeline order.
* The weight store answers each accepted request with one stream in order, ending with ``last`` and starting a cycle later at the earliest, as the environment models it. The caches' own assertions (``ilm_coef_cache_rsp_pending``, ``ilm_chase_fill_rsp_pending``) check this in simulation, and ``ilm_wstore`` is not proved against it.
* The allocation rules of the walk proof are asserted, for the allocations a walk uses, by ``ilm_io_frame_walk_alloc_legal`` and ``ilm_io_frame_walk_alloc_order``, and not proved on the scheduler. The walk's group size (``group_size`` of the slot) and the expansion's (``group_code`` of the page) are assumed to agree, as ``ilm_sched`` derives one from the other.
* Both proofs run at small sizes (regions of 2 words, 4 PRBs, 4 allocations, one or two beats per uplink vector). The walks of 24 and 32 ports (three and four beats) and of more PRBs are not proved.

Assumptions
-----------

The environments and lane models stand for units that are left out of the proofs. Each of the four rules they rely on is written as a concurrent assertion at the end of the unit that produces it, so it runs in every top-level test, where the harness builds with ``--assert``. The lane rule, the order unit's part of the sequence rule and the cache and walk parts of the drain rule are also proved.

.. list-table::
   :header-rows: 1
   :widths: 30 30 40

   * - Rule relied on
     - Assertion in the RTL
     - Status
   * - ``ilm_io`` hands jobs to the QR lanes alternately, from lane 0 after reset
     - ``ilm_io_ce_lane_turn``
     - Proved unbounded on ``ilm_io_ce`` (``lanes.sby``, abc pdr), and held in every test of ``make test-top`` and ``make test-top-ref``.
   * - Each QR lane returns its jobs in the order it received them
     - ``ilm_qr_lane_order`` (each result header carries the job of the oldest header the lane took and has not returned)
     - Simulation only. Held in every test of ``make test-qr`` and ``make test-top``. The QR unit test also checks that the lanes and the route release each direction's jobs in sequence order.
   * - Jobs reach the weight store in sequence order from 0, one sequence number per job
     - ``ilm_order_job_sequence`` (jobs leave ``ilm_order`` in the order their headers were taken), ``ilm_order_job_order``, ``ilm_ws_merge_in_order``
     - The ``ilm_order`` part is proved unbounded at 8 ports and 4 layers with its five steps cut away (``write.sby``, under the step contracts that the five ``step_<step>.sby`` prove, all k-induction). ``ilm_prec`` and ``ilm_ws_merge`` are not proved and rest on ``ilm_ws_merge_in_order`` in simulation. Together with ``take_order`` of the route proof these give the order at the store. Held in every test of ``make test-top`` and ``make test-top-ref``.
   * - ``active_done`` is high only while no refill is requested and every accepted refill has delivered its last word
     - ``ilm_top_done_drained``
     - Split into local rules (see Refill drain). The rules of both coefficient caches and of the framing walk are proved unbounded on their own units (``cache.sby``, ``frame.sby``, k-induction). The arrival, prefetch and admission rules, the pipeline order from ``ilm_io`` to both caches and ``ilm_llr``, and the weight store's stream contract are held in simulation only. A bounded check of the whole path from reset, at 8 ports, 4 layers and 2 PRBs, reached only its 25th step at about 50 seconds per step in a trial run that is not kept as a target. Held in every test of ``make test-top`` and ``make test-top-ref``.

Results
-------

The handover, retirement, route, cache, walk and order-step proofs are unbounded, by k-induction with k = 4 (``smtbmc yices``), except the filter's with k = 6 and the write order with k = 2. The lane proof is unbounded by property-directed reachability (``abc pdr``). ``make formal-prove`` prints every assertion with its engine and whether it is bounded, and every assumption other than the reset of the first step with the proof that discharges it, or with the RTL assertions that check it in the top-level tests (``frame.sby``). A proof with such an assumption and neither named in its ``.sby`` file, or that names an RTL assertion the RTL does not contain, fails. A timeout of 300 seconds per proof is set in each ``.sby`` file, and a proof that ends in any state but PASS fails the target.

.. list-table::
   :header-rows: 1

   * - Proof
     - Assertions
     - Result
     - Measured by
   * - ``handover.sby``
     - 14
     - proved, unbounded
     - ``make formal-prove-handover``
   * - ``order.sby``
     - 10
     - proved, unbounded
     - ``make formal-prove-order``
   * - Handover twins in Verilator
     - 14 and the units' own
     - no failure in 4 seeds of 200,000 cycles
     - ``make formal-sim-handover``
   * - Retirement twins in Verilator
     - 10 and the units' own
     - no failure in 4 seeds of 200,000 cycles
     - ``make formal-sim-order``
   * - ``route.sby``
     - 7
     - proved, unbounded
     - ``make formal-prove-route``
   * - ``route3.sby``, ``route4.sby``
     - 7 each
     - proved, unbounded
     - ``make formal-prove-route3``, ``make formal-prove-route4``
   * - Route twins in Verilator
     - 7 and the route's own
     - no failure in 4 seeds of 200,000 cycles
     - ``make formal-sim-route``
   * - ``lanes.sby``
     - 1
     - proved, unbounded
     - ``make formal-prove-lanes``
   * - Lane twins in Verilator
     - 1 and the walk's own
     - no failure in 4 seeds of 200,000 cycles
     - ``make formal-sim-lanes``
   * - ``write.sby``
     - 4, under 15 contract assumptions
     - proved, unbounded
     - ``make formal-prove-write``
   * - ``step_fill.sby``
     - 9
     - proved, unbounded
     - ``make formal-prove-step_fill``
   * - ``step_front.sby``
     - 5, under 1 layer assumption
     - proved, unbounded
     - ``make formal-prove-step_front``
   * - ``step_select.sby``
     - 6, under 1 layer assumption
     - proved, unbounded
     - ``make formal-prove-step_select``
   * - ``step_sort.sby``
     - 5, under 1 layer assumption
     - proved, unbounded
     - ``make formal-prove-step_sort``
   * - ``step_filter.sby``
     - 7, under 1 layer assumption
     - proved, unbounded
     - ``make formal-prove-step_filter``
   * - Write-order and step twins in Verilator
     - 43 and the order unit's own
     - no failure in 4 seeds of 200,000 cycles (see Limits)
     - ``make formal-sim-write``
   * - ``cache.sby``
     - 6
     - proved, unbounded
     - ``make formal-prove-cache``
   * - ``frame.sby``
     - 15, under 3 table assumptions
     - proved, unbounded
     - ``make formal-prove-frame``

``make formal`` runs all seventeen. A simulation seed also fails if it sees fewer than 50 swaps, 50 retirements or 50 refill streams (for the route, 50 slots, 50 uplink jobs or 50 downlink jobs, for the lanes, 50 jobs on each lane and 50 walks, and for the write order, 50 jobs written, 50 detection jobs written and 50 jobs written with four more in the unit), because such a run would check too little. Its random stream asserts a reset about once every 4,096 cycles.

One run of ``make formal`` from an empty build folder took 376 CPU-seconds (user and system time, 4 make jobs and 2 Verilator jobs, on a machine shared with other builds). These figures predate the five-step order unit. For it, run side by side on the same shared machine, ``write.sby`` took 5 CPU-seconds, the step proofs 16 (fill), 22 (front), 37 (selection), 12 (post-sort) and 5 (filter), and the Verilator build of the write-order twins with its four seeds 41. Most of each step proof is spent reading the whole of ``ilm_order`` before the cut. The refill proofs add about 20 CPU-seconds. Run alone on a loaded machine, ``cache.sby`` took 2 CPU-seconds and ``frame.sby`` 15, and a whole ``make formal`` with an empty formal build folder but a warm compiler cache took 343.

Limits
------

* The weight store's write port delivers jobs in sequence order by construction of the environment, so ``sequence`` covers the weight store's retire path and the scheduler's count. Upstream of the store ``ilm_qr_route``, ``ilm_io_ce`` and the write order of ``ilm_order`` are proved. The order kept by ``ilm_prec`` and ``ilm_ws_merge`` rests on its assertions in simulation, and the drain rule behind ``active_done`` is proved only in its cache and walk parts (see Refill drain).
* The write-order proof compares the sequence numbers of the words only, at 8 ports and 4 layers with one lane per step. Their count per job, word indices and data are not checked, and the configurations with more ports, layers or lanes are not proved.
* The step contracts are proved with every step input free apart from the layer count, so they hold whatever the neighbouring steps and the reciprocal square root do. Apart from ``fill_progress``, no proof shows that a step finishes a job, and no bound on the cycles per job is proved. The cycle counts per job are measured by the step benches.
* The own token fields of the front (``row_h``, ``row_mu``) and of the post-sort come from cut datapaths, so their stability under a stalled output rests on the steps' own assertions (``ilm_order_front_out_stable``, ``ilm_order_sort_out_stable``) in simulation.
* ``step_front.sby`` was measured on copies of the front's files in which their assertions sit inside ``ifndef SYNTHESIS``, because Yosys cannot read them otherwise, and the simulation with the lint warnings of ``ilm_pkg`` and ``ilm_order_filter_eta`` made non-fatal. Until the RTL has both, ``make formal-prove-step_front`` and ``make formal-sim-write`` fail.
* The slot contracts of the front and the post-sort are not proved, because their RAM addresses and enables come from cut datapaths. They are asserted in the write-order simulation, and ``slots`` and ``rams`` of ``write.sby`` hold for them, since those count jobs only.
* The job count of a slot is taken from the commit engine. Whether it matches the descriptors is left to simulation.
* Only the bank selection is proved. The data that a response carries is not compared with what was written, and the bank RAM contents are outside the proof.
* No liveness is proved. ``swap_rule`` gives a swap in the first cycle its conditions hold, but not that they are ever reached. Likewise the drain rules do not show that a refill ends or that the first vector of a group is ever admitted.
* Yosys defines ``SYNTHESIS``, so the proofs see the RAM wrapper's macro path with the simulation model of ``fakeram7_64x256``, and they do not see the units' own concurrent assertions. The Verilator twins use the flop path and run those assertions. The write-order and section proofs make ``ilm_ram_1r1w`` a black box.
