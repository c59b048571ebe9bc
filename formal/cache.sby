[options]
mode prove
# k-induction, so a pass holds at every depth
depth 4
timeout 300

[engines]
smtbmc yices

[script]
read_slang -DFORMAL --top ilm_formal_cache ilm_pkg.sv ilm_coef_entries.sv ilm_refill_observer.sv ilm_coef_cache.sv ilm_chase_fill.sv ilm_formal_pkg.sv ilm_formal_fill.sv ilm_formal_cache.sv
prep -top ilm_formal_cache
# The environment is built from registers, so it has no assumptions. It sends vectors only of
# held groups (ilm_coef_entries_arrive_cached) and a prefetch only as the first request after a
# flush (ilm_io_sfa_prefetch_first, ilm_io_llr_prefetch_first).

[files]
../rtl/ilm_pkg.sv
../rtl/ilm_typedef.svh
../rtl/ilm_coef_entries.sv
../rtl/ilm_refill_observer.sv
../rtl/ilm_coef_cache.sv
../rtl/ilm_chase_fill.sv
ilm_formal_pkg.sv
ilm_formal_fill.sv
ilm_formal_cache.sv
