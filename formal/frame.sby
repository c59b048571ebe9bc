[options]
mode prove
# k-induction, so a pass holds at every depth
depth 4
timeout 300

[engines]
smtbmc yices

[script]
read_slang -DFORMAL --top ilm_formal_frame ilm_pkg.sv ilm_io_frame_walk.sv ilm_io_frame.sv ilm_formal_pkg.sv ilm_formal_walk.sv ilm_formal_frame.sv
prep -top ilm_formal_frame
# the table rules are those of the allocations the walk uses
# assumptions are asserted by ilm_io_frame_walk_alloc_legal and ilm_io_frame_walk_alloc_order

[files]
../rtl/ilm_pkg.sv
../rtl/ilm_typedef.svh
../rtl/ilm_io_frame_walk.sv
../rtl/ilm_io_frame.sv
ilm_formal_pkg.sv
ilm_formal_walk.sv
ilm_formal_frame.sv
