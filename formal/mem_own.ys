# =============================================================================
# mem_own.ys : read ak_mem with its bank datapaths cut
# =============================================================================

read_slang -D FORMAL -D SYNTHESIS --blackboxed-module ak_mem_bank --blackboxed-module ak_mem_xbar --top ak_fv_mem -f build/formal/ak_mem.f formal/ak_fv_mem.sv
hierarchy -top ak_fv_mem
cutpoint -blackbox

# Prepared here once for all tasks, so that the proof tool finds little
# left to do in each
proc
flatten
prep -top ak_fv_mem
