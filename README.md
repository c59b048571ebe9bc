# Illimani-MIMO

Illimani-MIMO is a multi-user MIMO detector and precoder for one 273-PRB, 30 kHz NR TDD carrier on a 32T32R radio. In uplink symbols it combines 32 receive ports into up to 8 layers, detects them by linear MMSE, BLAST-ordered MMSE decision feedback or Chase list detection, and returns soft bits up to 256QAM to the LDPC decoder. In downlink symbols the same complex multiply array applies a regularized zero-forcing precoder to up to 8 layers and drives 32 ports. Weights are computed a slot ahead from the channel estimates, per PRB group, into two weight banks that swap at slot boundaries. The block runs on one 368.64 MHz clock and takes one 32-port vector every 4 cycles. This is release 1.0, and the ID register reads 0x494C4D10. The same RTL also builds for a 64T64R radio, with 64 ports and 16 layers (the wide configuration), whose uplink weight engine does not yet meet its job interval (see the known issues).

```
            APB ──► ilm_regs ──► ilm_sched ─────────────────────────────────┐ slot and job control
                       ▲  irq      │ allocation tables                       ▼
 s_axis_ce ──► ilm_io ─┼──► ilm_qr lane 0 ─┐              ┌► ilm_order (UL) ─┐
                       │    ilm_qr lane 1 ─┴► ilm_qr_route ┤                  ├► ilm_ws_merge ► ilm_wstore
                       │     (shared ilm_rsqrt)            └► ilm_prec  (DL) ─┘   (bank A, bank B)
                       │                                                                │ group terms
 s_axis_rx ──► ilm_io ─┴──► ilm_sfa ──► ilm_chase ──► ilm_llr ──► ilm_io ──► m_axis_llr │
 s_axis_dl ──► ilm_io ─────► ilm_sfa ─────────────────────────► ilm_io ──► m_axis_tx  ◄─┘
```

## Features

- APB registers, three descriptor pages with COMMIT, malformed-descriptor checks for every field, uplink and downlink allocation groups with co-scheduled UEs, interrupts and saturation counters (combiner, LLR clipping, downlink clipping, weight engine, list detector).
- Channel-estimate ingest matched by slot tag, direction and PRB (`NEXT_TAG` lets software continue the tags across a reset), with group averaging over 1, 2 or 4 PRBs (and a short last group of any length), conjugated loads and `sqrt(alpha)` for downlink jobs.
- Sorted modified Gram-Schmidt QR lanes on the extended matrix (two, or four at the wide configuration, each with one complex multiplier per row bank), sharing one table-and-Newton reciprocal square root, with results routed in job sequence order.
- The order unit: the LMMSE filter with a correction for the loss of orthogonality of the 24-bit QR; the BLAST post-sort, unit-triangular feedback terms and unbiased front-end filter for decision feedback; the list layer of Selection Algorithm #1 through a Schur-complement recursion for Chase mode. It is a pipeline of five steps with complex multipliers of their own, which hand each job on with a token and keep its rows in shared RAM rings.
- The precoder: `W = Q1 R^-H` by back-substitution, layer amplitudes and per-port power normalization by `beta = min(1, sqrt(Plimit / max P))`.
- Double-buffered weight banks written in job sequence order, which swap only when the pending slot's jobs have retired and the active slot has drained in both directions. Each bank holds one store for the combiner and one for the list detector, each with its own read port, so the reads of a group never wait on the other reader.
- The combining array (ports x layers / 4 complex MACs) for uplink combining and downlink precoding, the list detector (one stage per layer, two candidates per cycle each, fixed work per vector) with an ML-consistent cost, max-log LLRs with the fallback for bits without a counter-hypothesis, in NR bit order, and per-UE LLR packing with TDEST, TKEEP and TLAST.
- Framing recovery on every port: start-of-slot resynchronization, zero fill of lost symbols, erased padding, an idle timeout, mixed uplink and downlink symbol maps, and reset in mid-traffic.

## Configurations

The configuration struct `ilm_cfg_t` in `rtl/ilm_pkg.sv` has three settings, all built from the same RTL. The reference configuration (32 ports, 8 layers, 273 PRBs, 16 UEs, 2 QR lanes of 8 complex multipliers, 8 precoder multipliers, and 8, 8, 16, 8 and 16 complex multipliers in the fill, front, select, sort and filter steps of the order unit) is the product. Its 56 order-unit multipliers are 8 more than the specification's 48, as listed under known issues. The implementation configuration (8 ports, 4 layers, 24 PRBs, 16 UEs, 2 QR lanes of 4 complex multipliers, one complex multiplier in each order-unit step and 4 precoder multipliers) is the one used for synthesis and place-and-route. The wide configuration (64 ports, 16 layers, 273 PRBs, 16 UEs, 4 QR lanes of 40 complex multipliers, 64 precoder multipliers and two reciprocal square roots in the order unit) is for a 64T64R radio. Its order-unit lane counts are not yet final (see the known issues).

Every size of a port, struct, RAM and loop follows from the configuration. `ILM_TYPEDEF_ALL(cfg)` in `rtl/ilm_typedef.svh` forms the structs whose size depends on it, `ilm_top` invokes it and hands the types to the units as type parameters, and each unit synthesized alone gets them from its wrapper `syn/UNIT/UNIT_syn.sv`. The package maxima (64 ports, 16 layers, 16 UEs, 8 layers per UE) size only register fields and the descriptor format. The port widths, the index widths and the weight-store layout keep their earlier values at the reference and implementation configurations. 8 ports and 4 layers are the smallest sizes the RTL accepts, because the combining array needs ports x layers to be a multiple of 32, and the PRB count reaches only the framing, register, scheduler and weight-store logic. `rtl/ilm_ref.f`, `rtl/ilm_impl.f` and `rtl/ilm_wide.f` list the files of each build, and every flow run uses the implementation configuration.

## Layout

| Folder | Content |
|---|---|
| `rtl/` | SystemVerilog RTL, one module per file, file lists, the generated rsqrt table and its generator in `rtl/gen/` |
| `include/ilm_regs.h` | register header for software and the testbench |
| `doc/` | interface, numerics, design review, test plan and formal documents (reStructuredText) |
| `dv/model/` | C++ reference model, float64 and bit-accurate, the channel generator and the accuracy measurements |
| `dv/tb/` | C++ Verilator harness and top-level tests |
| `dv/unit/` | testbenches of the QR lanes, the order unit, the list detector, the precoder, the combining array, the weight store and the coefficient cache |
| `dv/py/` | NumPy, SciPy and py3gpp checks |
| `dv/mutants/` | mutant table (deliberate test bugs) and its scripts |
| `dv/tests/` | seeds and case lists, the test plan's cover points, and the known-issues list of failing tests |
| `dv/cover/` | coverage report and its exclusion list |
| `formal/` | SymbiYosys proofs |
| `syn/` | OpenROAD flow configuration of each unit and of the laid-out sub-blocks, constraints, and the report scripts |

## Running

The test command, which `.ci/run` calls after installing what it needs, is:

```
make lint elab test coverage mutants
```

`make test` runs every unit and top-level test target side by side, the proofs (`make formal`) among them, and closes with `N passed, N failed`. Every test build counts line, branch and cover-property coverage, and each run writes its counts and the test plan's cover points, so `make coverage` only merges them (`verilator_coverage`), reports each unit against 90 % and checks every cover point in `dv/tests/cases/cover_points.txt`. It must run in the same make call as `make test`. Toggle coverage is left out of CI because it made a unit bench's run five times as long (`COVERAGE_FLAGS=--coverage` in a clean build turns it on). `make test-top` derives the initial value of every flop from each case's seed and prints that seed (`+verilator+seed+N` replaces it), so a command repeats its run exactly. `make test-top-init` runs twelve cases from three initial seeds each and requires identical outputs, and `make test-top-sweep`, outside CI, runs the implementation case list from new initial seeds and prints the command that repeats each failure. Mutant copies are built without coverage or module inlining and through ccache, so a mutant recompiles only its own module. `make test` includes the wide configuration's top-level case list (`make test-top-wide`, one Verilator build shared by its cases) and the wide builds of the QR, order-unit, list-detector, precoder, combining-array, weight-store and coefficient-cache benches. `make lint` checks all three configurations and `make elab` the reference and implementation ones. Outside CI, `make test-top-wide-full-slot`, `make test-top-wide-weight-timing` and `make test-top-wide-dddsu` run the wide configuration's full-slot, weight-timing and DDDSU measurements, `make order-interval-wide` the order unit's job interval at 16 layers, and `make accuracy-wide` and `make accuracy-dl-wide` its accuracy. Other targets: `make accuracy` and `make accuracy-dl` (also run by `make test`), the mutant equivalence proofs `make prove-chase` and `make prove-ws-merge` (run by `make mutants`), and outside CI `make synth`, `make synth-top` and `make pnr` (OpenROAD flow; `syn/layout_report.py` reads a finished layout's reports into the table below). Tools: Verilator 5.052, slang, Yosys with read_slang, SymbiYosys, eqy, Verible, ccache, Python 3 with NumPy, SciPy and py3gpp 0.6.0.

A run of `.ci/run` on a fresh clone of commit 2bb7f9a with an empty HOME, on the machine's eight cores with nothing else running, passed in 1,266 s: lint 45 s, elaboration, tests and coverage 838 s (4,265 CPU-seconds), and the mutants 383 s (1,599 CPU-seconds), 42 killed and 1 proved equivalent of 43 run. Line and branch coverage was 94.3 % (`ilm_sfa`) to 100 %, with 124 of 124 cover points hit. The last run pinned to two cores (`taskset -c 0,1 bash .ci/run`) was made on commit adb9e1f, before two changes that share code without changing behaviour and before the changes to the flow scripts, and passed in 3,229 s (54 minutes). No two-core run of the current tree was made. The commits after 2bb7f9a change only the README.

## Measured results

Each figure is the one printed by the make target named beside it, at the configuration given. Limits are the specification's.

| Figure | Limit | Measured | Target |
|---|---|---|---|
| QR lane, cycles per 40 x 8 job, back to back (reference) | 400 | 366 per lane, 183 on average with two lanes | `make test-qr` |
| Order unit, cycles between job starts at 8 layers (reference), back to back and in mixed sequences | 200 | 198 in every mode; averages over the three seeds 182.2 to 182.5 (LMMSE), 184.0 to 185.5 (decision feedback), 186.5 to 187.2 (Chase, list of 8) | `make test-order` |
| Order unit, cycles between job starts at 4 layers (implementation), back to back and in mixed sequences | 200 | 168 in every mode, set by the sort step; averages over the three seeds 125.9 to 130.6 (LMMSE), 132.6 to 135.8 (decision feedback), 140.2 to 144.4 (Chase, list of 8) | `make test-order` |
| Precoder, cycles per job at 32 ports and 8 layers (reference) | 200 | 151.2 on average, longest single interval 176 | `make test-prec` |
| List detector, cycles per vector with a group change every 48 cycles | 4 | 4.000 | `make test-chase` |
| Uplink weights of a full 273-PRB Chase slot, cycles from the last estimate beat (reference) | 64,000 | 1,607 | `make test-top-ref` (`ref_weight_latency`) |
| The same, from the first accepted estimate beat, estimates at line rate (reference) | 64,000 | 55,252 | `make test-top-ref` (`ref_weight_latency`) |
| Input wait cycles in a full 273-PRB, 8-layer, 256QAM, list-of-8, per-PRB Chase slot, LLR port ready (reference) | 0 | 0 | `make test-top-ref` (`ref_full_slot`, also under LLR backpressure in `ref_full_slot_backpressure`) |
| Input wait cycles in per-PRB LMMSE, decision-feedback and Chase slots at line rate (reference) | 0 | 0 | `make test-top-ref` (`per_prb_line_rate`, `detect_per_prb_line_rate`) |
| Input wait cycles in a per-PRB slot at line rate (implementation) | 0 | 0 | `make test-top` (`per_prb_line_rate`, `detect_per_prb_line_rate`) |
| LMMSE per-layer SINR against float64, worst deviation up to 30 dB (32 ports, 8 layers, Kronecker channels at 4 to 30 degrees) | 0.1 dB | 0.0415 dB | `make accuracy` |
| Uncoded BER at 1e-3, bit-accurate against float64 of the same mode, 64QAM 4 layers and 16QAM 8 layers, 4 and 15 degrees | 0.25 dB | worst +0.190 dB (Chase, 64QAM, 4 degrees); LMMSE 0 to +0.004, decision feedback -0.105 to +0.001 | `make accuracy` |
| Pre-clip LLRs within 2 LSB of float max-log from the same candidate list | 99 % | 99.47 % of 6,880,000 (99.19 % over every SNR point of the sweeps); largest pre-clip value 386,952 in a 24-bit word | `make accuracy` |
| Precoded port EVM against float64 RZF, 32 ports, 8 layers, 273 PRBs, every group scaled by its power limit | -45 dB | -61.41 dB | `make accuracy-dl` |
| Q^H Q - I of the extended Q, worst against the stated bound | 1.0 of bound | 0.48 of bound | `make test-model` |
| Bank handover, in-order retirement, in-order routing of two QR lanes, lane turns of the estimate walk, write order of the order unit, refill rules of the coefficient caches and the framing walk | proved | 89 assertions in twelve proofs at small sizes, 88 proved unbounded by k-induction (k = 2 to 6) and one by abc pdr, of which 32 prove the step contracts that the order unit's write-order proof assumes | `make formal` |
| Weight-store reads per one-PRB group (reference) | 48 cycles | combiner 33 words, list detector 10 words, each on its own port (by construction); checked each group by the assertion `ilm_io_admit_next_group_cached` | `make test-top`, `make test-top-ref` |
| Mutants (deliberate test bugs) killed | every enabled row | 42 of 42 enabled rows run killed (m59 by the selection step bench, see the known issues), and m43 proved equivalent with its control mutant refuted; the table has 45 rows, 2 of them waived as equivalent | `make mutants` |
| Line and branch coverage per unit, over every unit and top-level test | 90 % | 94.3 % (`ilm_sfa`) to 100 %, `ilm_order` 96.9 % | `make coverage` |
| Cover points of the test plan hit | every point | 124 of 124 | `make coverage` |
| Unit netlists in the top-level harness, `ul_dl_short` against the model and the RTL's output digest | every unit | 10 of 10 pass with the RTL's digest on the tree before the configuration-sized structs (not run on the current tree), `ilm_qr` after its rounding terms were fixed (see the known issues, Synthesis front end) | `make gate` |
| Unit netlists started from X in Icarus, control outputs known after reset | every unit | 10 of 10 pass on the tree before the configuration-sized structs (not run on the current tree) | `make gate` |
| Unit RTL elaborated to generic cells and started from X in Icarus, control outputs known after reset | every unit | 9 of 10 pass, on commit 0568b36, whose RTL of those nine units is the current one apart from the four `$unsigned` casts of `ilm_qr`; `ilm_order` not run (the flattened netlist of the earlier unit did not compile in 35 minutes, and the rebuilt unit was not tried) | `make gate-reset-rtl` |
| QR lane, cycles per 80 x 16 job, back to back (wide) | 800 | 683 per lane, 170.7 on average with four lanes | `make test-qr-wide` |
| Order unit, cycles between job starts at 16 layers (wide) | 200 | missed: 491 (LMMSE), 470 (decision feedback), 470 (Chase, list of 0 or 1) and 610 (Chase, lists of 2 to 8), see the known issues | `make test-order` (printed by its wide case list), `make order-interval-wide` |
| Precoder, cycles per job at 64 ports and 16 layers (wide) | 200 | 157.1 on average, longest single interval 188 | `make test-prec` |
| List detector, cycles per vector at 16 layers with a group change every 48 cycles (wide) | 4 | 4.000 | `make test-chase` |
| Weight-store reads per one-PRB group (wide) | 36 cycles | combiner 33 words of 1,152 bits, list detector 35 words of 288 bits, each on its own port (by construction, with a build-time check and an assertion) | `make test-wstore`, `make test-top-wide` |
| Uplink weights of a full 273-PRB per-PRB Chase slot at 16 layers, cycles from the last estimate beat (wide) | 64,000 | 7,191 (commit adb9e1f) | `make test-top-wide-weight-timing` |
| The same, from the first accepted estimate beat, estimates offered at line rate (wide) | 64,000, LATE_JOB not raised | missed: 169,172, LATE_JOB raised, the estimate port waited 144,510 cycles (commit adb9e1f) | `make test-top-wide-weight-timing` |
| Input wait cycles in two full 273-PRB per-PRB Chase slots back to back, 16 layers, 256QAM, list of 8 (wide) | 0 | missed: 11,926 cycles of `s_axis_rx` wait inside the two slots (commit adb9e1f) | `make test-top-wide-full-slot` |
| DDDSU sequence of processing slots at per-PRB groups, every slot's weights retired by its swap, no input wait (wide) | met | missed: 155,030 cycles of wait on `s_axis_rx` and 419,427 on `s_axis_dl` against the timetable (commit adb9e1f) | `make test-top-wide-dddsu` |
| Input wait cycles in the wide LLR packing case (sixteen one-layer UEs, 128 LLRs a vector) | 0 | 0 | `make test-top-wide` (`wide_llr_packing`) |
| LMMSE per-layer SINR against float64, worst deviation up to 30 dB (64 ports, 16 layers) | 0.1 dB | 0.0182 dB | `make accuracy-wide` (model of commit dca92d7) |
| Uncoded BER at 1e-3, bit-accurate against float64 of the same mode, 16QAM 16 layers and 64QAM 8 layers on 64 ports, 4 degrees and wider | 0.25 dB | worst +0.150 dB (Chase, 64QAM, 8 layers, 4 degrees) over 12 sweeps | `make accuracy-wide` (model of commit dca92d7) |
| Pre-clip LLRs within 2 LSB of float max-log from the same candidate list (wide) | 99 % | missed: 96.85 % of 14,000,000, see the known issues | `make accuracy-wide` (model of commit dca92d7) |
| Precoded port EVM against float64 RZF, 64 ports, 16 layers, full load | -45 dB | -50.20 dB over the carrier, -44.70 dB in the worst single group | `make accuracy-dl-wide` (model of commit dca92d7) |
| Q^H Q - I of the extended Q at 80 x 16, worst against the stated bound | 1.0 of bound | 0.597 of bound over 96 jobs, 0.283 over the 46 wide dump cases | `make test-model` |

The BER points use 5,000 vectors each, eight points a sweep. The 16QAM 8-layer sweep at 4 degrees uses 4-wavelength element spacing, because with half-wavelength spacing it never reaches a BER of 1e-3. For the same reason the 16QAM 16-layer sweep at 4 degrees of `make accuracy-wide` uses 4-wavelength spacing (with half-wavelength spacing the BER stays near 0.25 at 33 dB). The BER and LLR figures are measured on the bit-accurate model, and the top-level tests show the RTL bit-exact with that model in every mode.

Synthesis at the implementation configuration, slow corner, 368.64 MHz (`make synth-UNIT`, stock flow with `SYNTH_ARGS = -noabc`, each unit through its wrapper `syn/UNIT/UNIT_syn.sv`), from commit ccb239c, whose RTL is that of the current tree. Every run ended with the constraint check below and passed it, and the check of the current tree, run again on the ten netlists, passed too. Multipliers are the generic `$mul` and `$macc` products of the coarse netlist, as `syn/report.py` counts them, and products by a constant are given in parentheses. The setup slack is the worst over all paths of the clock. The removal slack is the worst at the reset pins with the reset net still ideal and unbuffered (see below). Wall time and peak memory are those of these runs, two at a time beside one layout:

| Unit | Cells | Area (um^2) | Worst setup slack (ps) | Worst removal slack before placement (ps) | Multipliers | Wall time | Peak memory |
|---|---|---|---|---|---|---|---|
| `ilm_qr` (two lanes) | 293,575 | 34,953 | -80.0 | -12.8 | 122 (16) | 25 min | 1.8 GB |
| `ilm_order` | 302,499 and 12 `fakeregfile_128x64` | 43,304 | +238.2 | -12.8 | 58 (1) | 18 min | 1.9 GB |
| `ilm_prec` | 329,519 | 41,345 | +536.9 | -12.8 | 91 | 25 min | 2.0 GB |
| `ilm_chase` | 266,178 | 35,320 | +670.8 | -12.8 | 120 | 21 min | 1.7 GB |
| `ilm_sfa` | 129,313 | 16,494 | +699.2 | -12.8 | 40 | 11 min | 1.0 GB |
| `ilm_io` | 122,131 and 3 `fakeregfile_128x64` | 17,315 | +545.9 | -12.8 | none | 8 min | 1.0 GB |
| `ilm_llr` | 83,405 | 10,791 | +389.0 | +1.8 | 27 | 6 min | 0.7 GB |
| `ilm_sched` | 41,834 | 5,659 | +122.3 | -12.8 | 3 (1) | 3 min | 0.5 GB |
| `ilm_regs` | 25,313 | 3,470 | +509.0 | -12.8 | none | 1 min | 0.5 GB |
| `ilm_wstore` | 3,121 and 8 `fakeram7_256x256` | 22,408 | +903.5 | +1.8 | 4 (4) | under 1 min | 0.3 GB |
| top-level glue (`ilm_rsqrt`, `ilm_qr_route`, `ilm_ws_merge`, reset synchronizer) | 20,186 | 2,702 | +93.4 (paths between units, `make synth-top`) | | 5 | | |

`ilm_order` is synthesized flat with the stock flow, like the other units. Before placement the minimum input delay of `rst_n` (30 ps) arrives at the reset pins directly, and the set pins of flops that reset to 1 need 42.84 ps of removal time at the slow corner, so eight units show -12.8 ps there. The constraint check requires every reset pin to be timed but does not judge its slack before the reset net is buffered. The layouts below judge recovery and removal at both corners.

`syn/constraint.sdc` times the stated clock of 368.64 MHz (a period of 2,712.67 ps). Each unit port keeps 30 % of the period on either side, with the port delays taken from a flop clock pin because the register of the neighbouring unit sits behind a clock tree of the same latency. The minimum input delay is 30 ps and the minimum output delay is -20 ps, a receiver hold of 20 ps. A unit's `rst_n` is the output of the reset synchronizer in `ilm_top`, so it is timed like the unit's other inputs, its release is checked for recovery and removal at every reset pin, and its paths through logic to outputs (`pready`, `pslverr` and `tag_load` of `ilm_regs`) are timed. Only the `rst_n` pin of `ilm_top`, which reaches nothing but the synchronizer, is false-pathed. `make synth-UNIT` and `make pnr-UNIT` run `syn/constraint_check.tcl` on the unit's netlist before anything else reads it. The check fails unless the netlist has one clock at the stated period, every reset pin that is not tied off has a recovery and a removal check, every path from `rst_n` to an output is timed, and every output driven by logic has a hold check that requires 20 ps.

`make synth-top` synthesizes `ilm_top` with every unit reduced to its ports, replaces each unit by a timing model that OpenSTA extracts from the unit's own netlist, times the top level with them, and lists each unit's outputs that arrive after 30 % of the period. Its last run took the ten netlists of the table above, in 4 minutes with a 1.2 GB peak. The ten units, each counted once per instance, and the glue come to 1,910,649 cells and 268,714 um^2. The worst path between units met with +93.4 ps, from `ilm_sched` `active_slot` through `ilm_io` `active_alloc_index`, `ilm_sched` `active_alloc` and `ilm_io` `prefetch` into `ilm_chase`. The synchronized reset reaches every unit on one net, which the glue netlist leaves unbuffered on one inverter (about 5,300 fF), so its paths miss by up to 42,705 ps there. `syn/ilm_top/timing.tcl` prints them on their own line and times the data paths with the synchronizer's flops false-pathed. The reset net after buffering is timed only inside the unit layouts. A flat synthesis of the whole top was not attempted.

Layout (`make pnr-UNIT`, implementation configuration, eight threads, one block at a time, the earlier runs with the unit syntheses above beside them), read by `syn/layout_report.py`. Every block was laid out from the RTL and constraints of the current tree, at commits 74cb4f9 to 2bb7f9a, which differ from it and from each other only in the flow's scripts and in the weight store's hold margin. The first four blocks to be laid out (`ilm_ws_merge`, `ilm_io_frame`, `ilm_chase_metric` and `ilm_rsqrt`) were reported by the earlier `syn/corner_slack.tcl`, which did not yet require a path at every reset pin. The current script, run again on their final databases, found every reset pin timed and gave the same figures for the first three. Cells and area leave out fill cells and macros, an unrouted net is a signal net with two or more pins and no wire in the final database (`syn/routed_nets.py`), and recovery and removal are the checks at the reset pins, none where no flop of the block is cleared by `rst_n`. Slacks are in ps:

| Block | Cells | Area (um^2) | WC setup | WC hold | WC recovery | WC removal | BC setup | BC hold | BC recovery | BC removal | Unrouted nets | Routing DRC | Peak memory | Wall time |
|---|---|---|---|---|---|---|---|---|---|---|---|---|---|---|
| `ilm_regs` | 29,088 | 3,697 | +114.0 | +48.6 | +984.9 | +73.0 | +575.2 | +31.6 | +1,442.9 | +45.7 | 0 of 27,901 | 0 | 10.4 GB | 26 min |
| `ilm_wstore` (8 `fakeram7_256x256`, hold repaired with a 30 ps margin) | 10,536 | 833 | +723.1 | +68.1 | +1,635.2 | +53.5 | +902.4 | +27.6 | +1,732.3 | +39.7 | 0 of 8,221 | 0 | 14.8 GB | 30 min |
| `ilm_rsqrt` | 10,775 | 1,305 | +825.3 | +31.5 | +1,846.1 | +15.8 | +967.8 | +26.6 | +1,878.0 | +17.7 | 0 of 10,237 | 0 | 5.5 GB | 11 min |
| `ilm_qr_route` (30 % utilization) | 10,521 | 1,444 | +762.6 | +65.0 | +1,852.6 | +28.3 | +933.3 | +34.1 | +1,877.8 | +28.4 | 0 of 10,652 | 0 | 10.9 GB | 12 min |
| `ilm_ws_merge` (15 % utilization) | 1,927 | 152 | +451.5 | +74.0 | +1,877.2 | +31.5 | +771.3 | +42.1 | +1,889.5 | +28.8 | 0 of 2,384 | 0 | 2.5 GB | 3 min |
| `ilm_qr_cmul` (sub-block of `ilm_qr`) | 20,026 | 2,318 | +85.7 | +20.1 | none | none | +1,050.1 | +25.1 | none | none | 0 of 19,108 | 0 | 7.1 GB | 13 min |
| `ilm_chase_metric` (sub-block of `ilm_chase`) | 5,432 | 632 | +463.3 | +15.2 | none | none | +1,242.4 | +24.8 | none | none | 0 of 5,116 | 0 | 3.7 GB | 6 min |
| `ilm_io_frame` (sub-block of `ilm_io`) | 4,425 | 510 | +228.0 | +47.1 | +1,589.5 | +19.5 | +686.4 | +35.6 | +1,754.5 | +25.0 | 0 of 4,483 | 0 | 3.3 GB | 4 min |
| `ilm_llr_scale` (sub-block of `ilm_llr`) | 6,110 | 729 | +773.6 | +17.8 | none | none | +1,380.1 | +24.6 | none | none | 0 of 5,819 | 0 | 3.8 GB | 6 min |

`ilm_llr_scale` keeps its `rst_n` port, but synthesis removes every flop that it clears, because they feed only an assertion.

`ilm_sched` was not laid out with these constraints. Its three earlier runs, with `rst_n` false-pathed and a 2,713 ps clock, each stopped in detailed routing, the best after meeting setup (+0.55 ps) and hold (+8.57 ps) after global routing, so it is listed under known issues. The sub-blocks `ilm_prec_lane` and `ilm_sfa_dl` have configurations but have never been laid out. About 60,000 cells take 18 GB in ASAP7 layout, so a unit well above that does not fit the 24 GB machine. A smaller configuration of the same struct cannot bring the arithmetic units under that size, because 8 ports and 4 layers are already the smallest sizes the RTL accepts and the PRB count does not reach them. For each of them the largest repeated sub-block that fits has its own configuration in `syn/`, with the unit's configuration and SDC, and four of the six were laid out (table above). The cells of `ilm_prec_lane` and `ilm_sfa_dl` come from a synthesis of an earlier tree:

| Unit | Sub-block (`make pnr-BLOCK`) | Instances | Cells after synthesis (`make synth-BLOCK`) |
|---|---|---|---|
| `ilm_qr` | `ilm_qr_cmul`, one complex multiplier of a lane's MAC array | 4 per lane | 19,552 |
| `ilm_prec` | `ilm_prec_lane`, one solver lane | 4 | 30,611 |
| `ilm_sfa` | `ilm_sfa_dl`, the downlink combiner (the one uplink lane, 66,439 cells, is too large) | 1 | 35,806 |
| `ilm_chase` | `ilm_chase_metric`, one metric scaler (a whole stage is 51,420 to 61,771 cells) | 15 | 5,144 |
| `ilm_io` | `ilm_io_frame`, the uplink frame parser (`ilm_io_admit` takes a type parameter that the flow cannot set) | 2 | 3,598 |
| `ilm_llr` | `ilm_llr_scale`, one bit scaler | 8 | 5,806 |

## Known issues

Targets missed and weaknesses found, each with its reason. Failing tests are also listed in `dv/tests/known_issues.txt`, which the test runners read, so they are reported without failing CI.

| Item | Reason |
|---|---|
| Order-unit multipliers | The order unit has 56 complex multipliers at the reference configuration (8, 8, 16, 8 and 16 in its fill, front, select, sort and filter steps) against the specification's 48. The filter needs 16 for its 2,048 products per job. With 8 selection lanes, which would make 48, `make test-order` at the reference configuration passed with a worst interval of 198 cycles, but the selection's own bench (`make test-order-select`, built with 8 lanes) measured 193 cycles at 8 layers back to back and 200 under contention for the reciprocal square root, against the bound of 200 and the bench's step limit of 190. A selection at the bound with no proof that its contention is the worst case was not taken, so the reference configuration keeps 16 selection lanes. This was the second attempt at 48. |
| Reference elaboration | `make elab` keeps the hierarchy and checks each module on its own, once for every set of instances with identical bodies (read_slang's instance caching). `make elab-ref` took 624 CPU-seconds on one core with a 3.9 GB peak on a machine shared with other builds, against 1,446 CPU-seconds and 5.6 GB without instance caching in a two-core CI run. A combinational loop through module ports is not seen by these checks and is left to lint, where Verilator reports it. |
| Units too large for layout | `ilm_qr`, `ilm_order`, `ilm_prec`, `ilm_chase`, `ilm_sfa`, `ilm_io` and `ilm_llr` are each far above the roughly 60,000 cells that one layout run can hold on a 24 GB machine, at every configuration the RTL accepts (see the synthesis table), so none of them is laid out whole. The architecture's aim of under 40,000 cells per unit at the implementation configuration is missed by every arithmetic unit. The sub-blocks chosen to stand for six of them are small beside their units (3,598 to 35,806 cells against 83,405 to 329,519), so their layouts show little of the units' routing. |
| Layout | With the constraints of the current tree, `ilm_regs`, `ilm_rsqrt`, `ilm_qr_route`, `ilm_ws_merge` and the sub-blocks `ilm_qr_cmul`, `ilm_chase_metric`, `ilm_io_frame` and `ilm_llr_scale` finished with every net routed, no routing DRC violation and positive setup, hold, recovery and removal slack at both corners (`make pnr-BLOCK`), where the three sub-blocks without reset flops have no recovery or removal check. `ilm_wstore` did so on its second run, with its hold repaired to a margin of 30 ps (`HOLD_SLACK_MARGIN` in `syn/ilm_wstore/config.mk`). Its first run, with no margin, met everything but hold at the fast corner, where the write-data flops missed the 50 ps hold of the macros' data pins by up to 26.2 ps. `ilm_sched` was not laid out with these constraints. Each of its three earlier runs, with `rst_n` false-pathed and a 2,713 ps clock, stopped in detailed routing, the best after +0.55 ps of setup and +8.57 ps of hold slack after global routing, and it was not run again. The sub-blocks `ilm_prec_lane` and `ilm_sfa_dl` have never been laid out. No layout covers the top level, so the synchronized reset net between the units is timed only unbuffered, by `make synth-top`. |
| Port budgets between units | Each unit is synthesized against 30 % of the period on each side of its ports, which bounds a path between units only if both sides keep to it. `make synth-top` on the current netlists lists these outputs as arriving later, as a share of the period: `ilm_sched` `active_alloc` and `pending_alloc` (0.65), `page_clear` (0.41), `ue_totals` (0.38), `swap` and `page_state` (0.37), `active_slot` and `pending_slot` (0.36); `ilm_regs` `prdata` (0.51), `desc_rd_data` (0.47), `pslverr` (0.45), `pready` and `tag_load` (0.44), `tag_load_value` (0.31); `ilm_io` `prefetch` and `sfa_prefetch` (0.50), `active_alloc_index` (0.48), `dl_mode` (0.40), `sfa_flush` (0.37), `ce_first_beat` (0.32); `ilm_qr` `ce_ready` (0.38), `ilm_wstore` `req_ready` (0.37) and `ilm_order` `qr_ready` (0.34). None was registered, and every data path through them meets at the top level. The latest path from `rst_n` of `ilm_regs` to `pready`, `pslverr` or `tag_load` arrives earlier than the latest from `paddr`. `active_alloc`, `pending_alloc` and `desc_rd_data` are reads by an index that the receiving unit sends in the same cycle, and `active_alloc_index`, `prefetch` and `sfa_prefetch` carry that index and its result on, so a register would add a cycle to every allocation walk. `prdata`, `pready` and `pslverr` complete an APB access in its access phase, and a register would add a wait state to every access. `tag_load` and `tag_load_value` pass an APB write to `ilm_io` in the cycle it is taken. `swap`, `page_clear`, `sfa_flush`, `dl_mode` and `ce_first_beat` are strobes of the same cycle's handshake or slot start, and `req_ready` is the weight store's grant of the same cycle's requests. `active_slot`, `pending_slot`, `ue_totals`, `page_state`, `ce_ready` and `qr_ready` are formed inside their units from the units' own state, so a copy registered from next-state logic may keep the cycle behaviour. That was not tried, because it would change `ilm_sched`, `ilm_qr` and `ilm_order` after their netlists had gone into the gate-level runs. |
| Area of `ilm_order` | The flat synthesis of the current tree at the implementation configuration gives 302,499 cells and 12 register-file macros against the specification's 150,000 cells, with the clock met (+238.2 ps, `make synth-ilm_order`). The second attempt at its area gave 305,850 cells, after 358,998 in the first synthesis of the rebuilt unit, and the configuration-sized structs took off the rest. The second attempt moved the fill, front, sort and filter onto one sliced multiplier (`ilm_order_mult`), gave the fill's Gram lane three real products, made the single sort lane take two cycles for each complex product on two real products with its working rows in one RAM per entry, let the filter's `η` borrow the gain multiplier of `φ`, gave the selection's candidates one shared row write, and put the R and Gram rows in one RAM large enough for a macro. Standalone synthesis of each step with the same flow gave, before and after: front 64,422 and 62,245 cells, fill 30,681 and 27,221, select 82,631 and 77,961, sort 82,365 and 65,132, filter 46,369 and 35,926. About 36,300 flops remain. The largest parts are the token register of every step (about 1,750 bits each, with an enable multiplexer per bit), the candidate arrays of the selection (pivot rows, coefficients and diagonals written with enables) and, in every step, the lane and scale multipliers, about a third of each step's cells. Reaching 150,000 would take multipliers shared between the users inside a step and a token narrowed to the fields each step reads, both of which change the steps' programs and cycle counts. Neither was done. |
| Order-unit step benches | `make test-order-STEP` for the five steps of `ilm_order` runs outside CI (see the test plan, Order unit), because its ten Verilator builds would lengthen the two-core CI run. In CI the unit is checked by `make test-order`, the top-level tests and the order proofs, and the mutant run builds the selection's bench for m59. That mutant, a wrong low bit in one partial product of the selection lane, was caught by `make test-order` at the reference configuration until the `exponent-extremes` case drew its channels anew, which moved the random draws of every later case, and it now passes every seed of the case list. `make test-order` therefore checks the selection's arithmetic only through the list layer it picks. |
| Selection at one layer | The numerics specification skips the list-layer selection when `L = 1`, while the model forms `Psi` there for Chase jobs with a list of two or more and counts its saturations, and the front step follows the model. `Psi_00` of a consistent QR result stays below 2^30, so no count can arise from it by reasoning, but no test shows it. Found by comparing the model with the specification. |
| Order unit at 16 layers | At the wide configuration `ilm_order` gives every weight-store word bit-exact with the model in every mode (the wide case list of `make test-order`, and three seeds of its full case list outside CI), but it starts 16-layer jobs 470 to 610 cycles apart against the specification's 200. `make order-interval-wide` measured 610 cycles between job starts in LMMSE, decision feedback and Chase with lists of 2 to 8, and 470 in Chase with a list of 0 or 1, and the wide case list of `make test-order` printed 491 (LMMSE), 470 (decision feedback), 470 (Chase, list of 0 or 1) and 610 (Chase, lists of 2 to 8). Every step holds a 16-layer job longer than 200 cycles: fill 356, front 609, select 416, sort 485 and filter 566 (worst over 60 jobs, from taking a job to offering it). The steps still keep one job each and run the post-sort's pivots and each candidate's Schur pivots as one chain, and the number of steps and the ring slot counts (`OrderSteps`, `OrderQSlots`, `OrderRSlots`, `OrderRowSlots`, `OrderPsiSlots`, `OrderStageSlots` in the package) are the same at every configuration, where the plan has them follow the number of jobs in flight. The front uses at most one lane per layer, so its 609 cycles do not shrink with more lanes, and the wide configuration sets 16 front lanes. With `order_rsqrt_units` at 2 the selection and the post-sort each have a reciprocal square root of their own, so the selection's 16 candidates of 15 pivots still share one unit, and a larger count has no effect. The other lane counts of `IlmCfgWide` (32, 64, 32 and 128 in the fill, select, sort and filter) are placeholders, because lanes alone cannot bring the steps to 200 cycles. |
| Wide weight engine | With the order unit at 470 to 610 cycles a job, the wide configuration misses the weight targets of DR-23 and DR-24. `make test-top-wide-weight-timing` measured 169,172 cycles from the first accepted estimate beat of a full per-PRB Chase slot at 16 layers to its last retired job, with LATE_JOB raised (7,191 from the last beat), against the specification's 64,000. `make test-top-wide-dddsu` measured 155,030 cycles of wait on `s_axis_rx` and 419,427 on `s_axis_dl` against the radio's timetable over a DDDSU sequence, against the specification's 0. `make test-top-wide-full-slot` measured 11,926 cycles of input wait inside two back-to-back full per-PRB Chase slots, against the specification's 0. The QR lanes (683 cycles per 80 x 16 job against 800, `make test-qr-wide`) and the precoder (157.1 cycles per job on average and 188 at worst against 200, `make test-prec`) meet their limits. |
| Wide reset case | `wide_reset_traffic` (`make test-top-wide`) waits for an offered `s_axis_rx` beat after the reset and times out at cycle 51,686. The harness's source clears its valid in the cycle the block accepts a beat, so an offered beat is seen only when the block refuses one, and at 64 ports the block took every beat before the reset without refusing one, which is the probable cause. The case stays in, listed in `dv/tests/known_issues.txt`. |
| LLR accuracy at 16 layers | `make accuracy-wide` (on the model of commit dca92d7) puts 96.85 % of 14,000,000 pre-clip LLRs within 2 LSB of float max-log from the same candidate list, against the specification's 99 % (97.50 % in a first run). Within the 8-bit range the share is 99.94 % or more, and the misses are large pre-clip values of the 64QAM 8-layer sweeps at 4 degrees in decision-feedback and Chase mode. In the same sweeps one vector's combiner output reaches -70.5 grid units in float64 and saturates at -64 in the 19-bit format at 32 dB, which gives the bit-accurate BER a floor of 7.5e-5. The other wide accuracy figures meet their limits (Measured results). |
| QR orthogonality bound | In `make test-model`, one job of a seeded draw of 344 random 40 x 8 jobs (8 layers, sigma at 2^-8 of the largest channel entry, 5 degrees) has `Q^H Q - I` at 1.255 of the bound that the numerics specification states for 40 x 8. The Measured results' 0.48 of the bound comes from the fixed case list. The case (`qr_bound_ref`) stays in, listed in `dv/tests/known_issues.txt`. At 80 x 16 the worst of 96 jobs is 0.597 of the bound stated for that size. |
| Wide elaboration | `make elab` checks the reference and implementation configurations only. Yosys did not finish reading the precoder alone at the wide configuration in 15 minutes (7.4 GB), because its job buffers are flops read by a variable index, so the wide build has no elaboration check for latches, loops or undriven nets. `make lint` covers it with Verilator and slang. |
| Flop arrays read by index | The QR lanes keep each job's extended matrix in flops read by variable row and column (`ilm_qr_matrix`), about 123,000 flops a lane at the wide configuration, and the precoder keeps its job buffers the same way (about 197,000 bits at the wide configuration), where RAM wrappers read by address are the rule. At the implementation configuration the row index of the QR matrix is the slowest input of the lane's multipliers (below). |
| Synthesis | `ilm_qr` misses the clock by 80.0 ps at the slow corner before placement (`make synth-ilm_qr`), on a path from the row index of the lane's operand register through the matrix read multiplexers into a multiplier's partial products. Against the syntheses made before the structs became sized by the configuration, four units grew: `ilm_sched` from 40,784 to 41,834 cells (the layer-count checks of the descriptor walk), `ilm_sfa` from 128,030 to 129,313, `ilm_wstore` from 3,098 to 3,121 and `ilm_prec` from 326,259 to 329,519. Before placement eight units show -12.8 ps of removal slack at the set pins of flops that reset to 1, with the reset net still ideal. The constraint check requires those checks to exist but does not judge them, and of the eight only `ilm_regs` has been laid out (removal +73.0 ps at WC and +45.7 ps at BC), so the removal of `ilm_qr`, `ilm_order`, `ilm_prec`, `ilm_chase`, `ilm_sfa`, `ilm_io` and `ilm_sched` after buffering has not been shown. |
| Mutant draws | The rows whose lines are gone left the table (m21, m31, m39, m41 and m42, and the control c31), and the rows whose lines moved, m13, m30 and m50 into the files split from their units, follow them. No rows were drawn on the lines changed for the configuration-sized structs and the wide configuration. |
| Files past 600 lines | `rtl/ilm_prec_solve.sv` has 679 lines (about 524 of logic) and `rtl/ilm_order_sort.sv` about 623 lines of logic and `rtl/ilm_order_sort_rows.sv` about 602, after the splits of this change. |
| Struct ports | `ilm_qr_load` and `ilm_qr_out` carry the job between them as a vector of `$bits(ce_beat.job)` bits rather than as a `JobT` type parameter. |
| Layer-sum reason | A co-scheduled descriptor that takes its group past the configuration's layer count is dropped with reason LAYER_SUM, as a group past 8 layers was before, and a descriptor whose own count is past the configuration's with reason LAYERS. |
| Refill rules | The list detector now drops a group it holds when the prefetch of the next group finds no free entry, so the simulation rule `ilm_refill_observer_kept` allows that drop, and the cache proof's environment (`cache.sby`) sends a prefetch only after a flush, so the proof does not reach that path. |
| Multipliers of the order steps | The fill, front, sort and filter steps build their products from one sliced multiplier, `ilm_order_mult`. The selection lane keeps a multiplier of its own (`ilm_order_select_lane`), which sums a pair of products and the rounding half in one adder tree, and the QR lanes use `ilm_qr_cmul`, so three multiplier modules remain. The sort lane's path for more than one lane repeats the partial-product and combine functions of `ilm_qr_cmul` at other widths, and the order benches' configuration and channel helpers in `order_bench.h` repeat those of the QR, list-detector and precoder benches (found by `duplicates` over this change, not mended). The six benches of the order unit share their helpers through `dv/unit/order/order_bench.h`. |
| Estimate tags across a reset | `NEXT_TAG` keeps estimate blocks from before a reset out only if software writes it after the reset with the tag that follows the last one it gave the estimator. Left at 0, a block of an earlier slot with a tag 1 to 127 newer than the first new slot ends that slot's walk and is later taken by the slot that gets its tag (`reset_estimates_tag_zero`). The rest of a block cut by the reset is handled by its own tag only if the estimator holds `tuser` through every beat of a block. |
| Randomized tests | `random_traffic_*` and `random_faults_*` check LATE_JOB on every slot, but they keep DEADLINE clear of each slot's retirement window, whose upper end is a bound from the specification's job limits. A weight engine slower than those limits would fail them on a slot taken as on time, and the tests do not show the cycle in which LATE_JOB is raised. They cannot make a short last group at the implementation configuration. The test plan's Gaps section lists the rest. |
| Initial state | Each `make test-top` case runs from the one initial state that its seed gives. Only the twelve cases of `make test-top-init` compare outputs across initial seeds, and `make test-top-sweep` (outside CI) checks only that each run passes. One sweep of the 83 cases from the initial seeds 1435996269 and 988028451 (`make test-top-sweep SWEEP_COUNT=2`) passed all 166 runs. |
| Formal environment | The lane turns of the estimate walk are proved (abc pdr), and the order unit's write order is proved with its five steps cut away, under step contracts that a proof of each step discharges. The front and sort steps' RAM slot contracts and the stability of their own token fields are held in simulation only, and no progress bound is proved for any step but the fill. That the datapath has no refill open when it reports a slot done (`ilm_top_done_drained`) is proved only in parts. The rules of the two coefficient caches and of the framing walk are proved on those units, while the arrival, prefetch and admission rules, the pipeline order from `ilm_io` to both caches and `ilm_llr`, and the weight store's stream contract are held in simulation only (`doc/formal.rst`, Refill drain). That each QR lane returns its own jobs in order is asserted (`ilm_qr_lane_order`) and not proved. The lane proof's environment reads two internal signals of `ilm_io_ce`. Sharing added to save area in the order unit is held by assertions in simulation only: one access per cycle to the joint R and Gram RAM, to the RAM and the gain multiplier that the filter's `φ` and `η` share at one lane, and the single dot-product register of the sort at one lane. |
| Mutant equivalence proofs | m43 counts as equivalent only because a control mutant, which changes behaviour, is refuted by the same setup. Its proof (`make prove-ws-merge`) holds under three rules on the merge's sources (sequence numbers per job, one input holding the lower numbers of a slot, `slot_start` with no job open). The row of m31 left the table with its line when the list detector's group terms moved into numbered slots, and `make prove-chase` remains as a proof of the list detector against another tree without a row that uses it. |
| Coverage | Toggle coverage is not run in CI. Short last groups of 2 and 3 PRBs cannot occur at either configuration (273 leaves a last group of 1 PRB for group sizes 2 and 4, and 24 divides by every size), so they are not cover points. |
| Input buffers | At the reference configuration the 51-beat uplink input buffer still sits in four register-file macros with 51 of their 128 words used. The margin of 8 cycles on the first group's fetch after a start of slot rests on reasoning, and the assertion on the read schedule does not cover the first group after a swap. |
| Synthesis front end | slang, the front end of Yosys here, types a one-bit select of a variable whose type is a signed typedef as signed, where the standard makes it unsigned. Four rounding terms of the QR lanes had that shape, and the `ilm_qr` netlist added -1 where the RTL adds 1 (found by `make gate`, see the test plan, Gate-level runs). They now cast the bit through `$unsigned`. Only casts of a one-bit select were searched for, so a bit of a signed typedef variable used in arithmetic elsewhere would go unseen until a gate-level run meets it. |
| Gate-level sign-off | `make gate` ran all ten unit netlists of the tree before the configuration-sized structs from X in Icarus and in the top-level harness (see the test plan, Gate-level runs), and every unit passed both, `ilm_qr` after the fix of its rounding terms that the first run of its netlist led to. Every unit's RTL has changed since and each unit is now synthesized through a wrapper (`syn/UNIT/UNIT_syn.sv`) whose netlist has the wrapper's name, which `make gate` does not yet expect, so no gate-level run of the current tree was made. The whole top was not joined in one Verilator build (`make gate-top`), whose single-unit build peaks add up to about 33 GB, and `make gate-reset-top` was not run, so no check has started the whole block from X. |
| LMMSE accuracy above 30 dB | Up to 0.165 dB from float64 for a layer at 31.4 dB SINR (6 degrees, 35 dB per-port SNR). Outside the specification's range, printed by `make accuracy` as information. |
| 256QAM layers below about -7 dB SINR | The combiner output saturates (its range is -64 to 64 grid units, unchanged by the wider word). Counted in `SFA_SAT`. |
