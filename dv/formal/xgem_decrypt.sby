[tasks]
w32
w64
bmc_w32
bmc_w64

[options]
w32: mode prove
w64: mode prove
bmc_w32: mode bmc
bmc_w64: mode bmc
depth 24
bmc_w32: depth 24
bmc_w64: depth 24
timeout 900

[engines]
smtbmc bitwuzla

[script]
# build index of hbl_pkg::build_cfg(): the parameter-range minimum at W = 32
# and the XGS-PON build at W = 64
--pycode-begin--
builds = {"w32": 4, "w64": 3}
flags = "".join("-G BUILD=%d" % builds[width] for width in builds if width in tags or "bmc_" + width in tags)
output("read_slang -D SYNTHESIS -D FORMAL %s --top fv_xgem_decrypt hbl_pkg.sv hbl_xgtc_pkg.sv fv_aes128_pass.sv hbl_xgem_decrypt.sv fv_xgem_decrypt.sv" % flags)
--pycode-end--
prep -top fv_xgem_decrypt

# paths from the repository root, where make runs
[files]
rtl/hbl_pkg.sv
rtl/hbl_xgtc_pkg.sv
dv/formal/fv_aes128_pass.sv
rtl/hbl_xgem_decrypt.sv
dv/formal/fv_xgem_decrypt.sv
