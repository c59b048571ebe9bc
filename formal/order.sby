[options]
mode prove
# k-induction, so a pass holds at every depth
depth 4
timeout 300

[engines]
smtbmc yices

[script]
read_slang -DFORMAL --top ilm_formal_order ilm_pkg.sv ilm_ram_sp.sv fakeram7_64x256.sv ilm_sched_commit.sv ilm_sched.sv ilm_wstore.sv ilm_formal_pkg.sv ilm_formal_env.sv ilm_formal_bench.sv ilm_formal_order.sv
prep -top ilm_formal_order

[files]
../rtl/ilm_pkg.sv
../rtl/ilm_typedef.svh
../rtl/ilm_ram_sp.sv
../syn/models/fakeram7_64x256.sv
../rtl/ilm_sched_commit.sv
../rtl/ilm_sched.sv
../rtl/ilm_wstore.sv
ilm_formal_pkg.sv
ilm_formal_env.sv
ilm_formal_bench.sv
ilm_formal_order.sv
