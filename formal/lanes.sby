[options]
mode prove
timeout 300

[engines]
abc pdr

[script]
read_slang -DFORMAL --top ilm_formal_lanes ilm_pkg.sv ilm_fifo.sv ilm_io_ce.sv ilm_formal_pkg.sv ilm_formal_lanes.sv
prep -top ilm_formal_lanes

[files]
../rtl/ilm_pkg.sv
../rtl/ilm_typedef.svh
../rtl/ilm_fifo.sv
../rtl/ilm_io_ce.sv
ilm_formal_pkg.sv
ilm_formal_lanes.sv
