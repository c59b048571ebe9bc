# the same proof with three lanes, whose turn wraps before its counter does
[options]
mode prove
# k-induction, so a pass holds at every depth
depth 4
timeout 300

[engines]
smtbmc yices

[script]
read_slang -DFORMAL -G Lanes=3 --top ilm_formal_route ilm_pkg.sv ilm_skid.sv ilm_qr_route.sv ilm_formal_pkg.sv ilm_formal_route.sv
prep -top ilm_formal_route

[files]
../rtl/ilm_pkg.sv
../rtl/ilm_skid.sv
../rtl/ilm_qr_route.sv
ilm_formal_pkg.sv
ilm_formal_route.sv
