read_slang -D SYNTHESIS -I ${GOLD_ROOT}/rtl --top ilm_chase_syn ${GOLD_FILES} ${GOLD_ROOT}/syn/ilm_chase/ilm_chase_syn.sv
hierarchy -top ilm_chase_syn
proc
flatten
memory_map
opt_clean
async2sync
opt
splitcells
opt_clean -purge
opt -fast
rename ilm_chase_syn gold
design -stash gold

read_slang -D SYNTHESIS -I ${GATE_ROOT}/rtl --top ilm_chase_syn ${GATE_FILES} ${GATE_ROOT}/syn/ilm_chase/ilm_chase_syn.sv
hierarchy -top ilm_chase_syn
proc
flatten
memory_map
opt_clean
async2sync
opt
splitcells
opt_clean -purge
opt -fast
rename ilm_chase_syn gate
design -stash gate

design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
equiv_struct -icells
equiv_simple
equiv_induct
equiv_status -assert
