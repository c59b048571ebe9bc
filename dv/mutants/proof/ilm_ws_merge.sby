[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 16

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS --top ilm_ws_merge_miter ilm_pkg.sv gold.sv gate.sv ilm_ws_merge_miter.sv
prep -top ilm_ws_merge_miter

[files]
ilm_pkg.sv
ilm_typedef.svh
gold.sv
gate.sv
ilm_ws_merge_miter.sv
