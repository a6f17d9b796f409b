# =============================================================================
# lx_ctx_port.sby : grant launch proof
# =============================================================================

# The prove task is a k-induction of 16 steps, more than one slot of S + 1
# cycles and past the first late start that a free offset can reach (step 14).
# The cover task reaches messages back to back after an offset fall, a launch
# at the largest offset and a late start.

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 16
cover: mode cover
cover: depth 48

[engines]
smtbmc yices

[script]
read_slang -D LX_PORTS=8 -D LX_CLASSES=1 -D LX_SLOT_CYCLES=10 --top lx_ctx_port_formal lx_pkg.sv lx_ctx_port.sv lx_formal_timebase.sv lx_ctx_port_formal.sv
prep -top lx_ctx_port_formal

[files]
../rtl/lx_pkg.sv
../rtl/lx_ctx_port.sv
lx_formal_timebase.sv
lx_ctx_port_formal.sv
