# ot_capture_ctrl: halt on bus error, arm only when the writer is idle.
# Run from this directory (make formal does).
[tasks]
prove
cover

[options]
# A task still running after this many seconds fails (TIMEOUT).
timeout 300
prove: mode prove
cover: mode cover
cover: depth 12

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang ot_pkg.sv ot_capture_ctrl.sv fv_ot_capture_ctrl.sv --top fv_ot_capture_ctrl
prep -top fv_ot_capture_ctrl

[files]
../rtl/common/ot_pkg.sv
../rtl/common/ot_assert.svh
../rtl/common/ot_capture_ctrl.sv
fv_ot_capture_ctrl.sv
