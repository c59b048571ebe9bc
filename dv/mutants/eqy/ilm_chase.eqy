# The submodules are byte-identical in both designs, so they are black boxes whose inputs must match.
# A control mutant that inverts the mode in the record buffer is also reported equivalent by this
# configuration, so a pass is no proof until that is explained.

[gold]
read_slang -D SYNTHESIS --top ilm_chase --blackboxed-module ilm_chase_fill --blackboxed-module ilm_chase_list --blackboxed-module ilm_chase_stage -G Cfg=ilm_pkg::IlmCfgImpl ${GOLD}/rtl/ilm_pkg.sv ${GOLD}/rtl/ilm_chase_metric.sv ${GOLD}/rtl/ilm_chase_fill.sv ${GOLD}/rtl/ilm_chase_stage.sv ${GOLD}/rtl/ilm_chase_list.sv ${GOLD}/rtl/ilm_chase.sv
hierarchy -top ilm_chase
prep -top ilm_chase
memory_map

[gate]
read_slang -D SYNTHESIS --top ilm_chase --blackboxed-module ilm_chase_fill --blackboxed-module ilm_chase_list --blackboxed-module ilm_chase_stage -G Cfg=ilm_pkg::IlmCfgImpl ${GATE}/rtl/ilm_pkg.sv ${GATE}/rtl/ilm_chase_metric.sv ${GATE}/rtl/ilm_chase_fill.sv ${GATE}/rtl/ilm_chase_stage.sv ${GATE}/rtl/ilm_chase_list.sv ${GATE}/rtl/ilm_chase.sv
hierarchy -top ilm_chase
prep -top ilm_chase
memory_map

[strategy sat]
use sat
depth 5
