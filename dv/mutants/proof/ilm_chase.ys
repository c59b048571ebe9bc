read_slang -D SYNTHESIS --top ilm_chase -G Cfg=ilm_pkg::IlmCfgImpl ${GOLD_FILES}
hierarchy -top ilm_chase
proc
flatten
memory_map
opt_clean
async2sync
opt
splitcells
opt_clean -purge
opt -fast
rename ilm_chase gold
design -stash gold

read_slang -D SYNTHESIS --top ilm_chase -G Cfg=ilm_pkg::IlmCfgImpl ${GATE_FILES}
hierarchy -top ilm_chase
proc
flatten
memory_map
opt_clean
async2sync
opt
splitcells
opt_clean -purge
opt -fast
rename ilm_chase gate
design -stash gate

design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
equiv_struct -icells
equiv_simple
equiv_induct
equiv_status -assert
