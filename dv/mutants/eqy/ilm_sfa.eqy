# The submodules are byte-identical in both designs, so they are black boxes whose inputs must match.

[gold]
read_slang -D SYNTHESIS --top ilm_sfa -G Cfg=ilm_pkg::IlmCfgImpl ${GOLD}/rtl/ilm_pkg.sv ${GOLD}/rtl/ilm_fifo.sv ${GOLD}/rtl/ilm_ram_1r1w.sv ${GOLD}/rtl/ilm_coef_entries.sv ${GOLD}/rtl/ilm_coef_cache.sv ${GOLD}/rtl/ilm_sfa_dl.sv ${GOLD}/rtl/ilm_sfa_lane.sv ${GOLD}/rtl/ilm_sfa.sv
hierarchy -top ilm_sfa
blackbox ilm_fifo* ilm_ram_1r1w* ilm_coef_cache* ilm_sfa_lane*
prep -top ilm_sfa
memory_map

[gate]
read_slang -D SYNTHESIS --top ilm_sfa -G Cfg=ilm_pkg::IlmCfgImpl ${GATE}/rtl/ilm_pkg.sv ${GATE}/rtl/ilm_fifo.sv ${GATE}/rtl/ilm_ram_1r1w.sv ${GATE}/rtl/ilm_coef_entries.sv ${GATE}/rtl/ilm_coef_cache.sv ${GATE}/rtl/ilm_sfa_dl.sv ${GATE}/rtl/ilm_sfa_lane.sv ${GATE}/rtl/ilm_sfa.sv
hierarchy -top ilm_sfa
blackbox ilm_fifo* ilm_ram_1r1w* ilm_coef_cache* ilm_sfa_lane*
prep -top ilm_sfa
memory_map

[match ilm_sfa]
gold-nomatch *pipe_valid*
gold-nomatch *pipe_phase*
gold-nomatch *read_active*
gold-nomatch *read_phase*
gold-nomatch *read_entry*
gold-nomatch *acc_*
gold-nomatch *round_*
gold-nomatch *out*
gold-nomatch *sat_*

[strategy sat]
use sat
depth 5

[strategy sby]
use sby
depth 16
engine smtbmc bitwuzla
