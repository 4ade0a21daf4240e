# =============================================================================
# mem_own.ys : read ak_mem with its bank datapaths cut
# =============================================================================

read_slang -D FORMAL -D SYNTHESIS --blackboxed-module ak_mem_bank --blackboxed-module ak_mem_xbar --top ak_fv_mem -f build/formal/ak_mem.f formal/ak_fv_mem.sv
hierarchy -top ak_fv_mem
cutpoint -blackbox

# proc only, because prep takes minutes on the unrolled bank loops and the
# proof tool prepares the netlist again anyway
proc
flatten
opt_clean
