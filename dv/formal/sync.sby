[tasks]
w32
w64
single_w32 w32 one
single_w64 w64 one
mode_w32 w32 mode

[options]
mode prove
depth 2
timeout 300
mode_w32: depth 4

[engines]
smtbmc bitwuzla

[script]
# build index of hbl_pkg::build_cfg(), the XGS-PON builds at W = 32 and 64
--pycode-begin--
flags = "-G BUILD=2" if "w32" in tags else "-G BUILD=3"
if "one" in tags:
    flags += " -G SINGLE_PSYNC=1"
if "mode" in tags:
    flags += " -D FV_ANY_MODE_CHANGE"
output("read_slang -D SYNTHESIS -D FORMAL %s --top fv_frame_sync hbl_pkg.sv hbl_frame_sync.sv fv_frame_sync.sv" % flags)
--pycode-end--
prep -top fv_frame_sync

# paths from the repository root, where make runs
[files]
rtl/hbl_pkg.sv
rtl/hbl_frame_sync.sv
dv/formal/fv_frame_sync.sv
