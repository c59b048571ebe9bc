export DESIGN_NAME = ilm_top
export DESIGN_NICKNAME = ilm_top_glue

# units are synthesized on their own, so only the top-level glue is mapped here
export SYNTH_CANONICALIZE_TCL = $(dir $(DESIGN_CONFIG))glue.tcl

# The reciprocal square root table is a 1024 x 15 ROM, which becomes gates, and the flow counts
# it as a memory.
export SYNTH_MEMORY_MAX_BITS = 15360

include $(dir $(DESIGN_CONFIG))../common.mk
