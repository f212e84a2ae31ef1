+incdir+rtl/include
rtl/pkg/cfy_pkg.sv
rtl/common/cfy_skid.sv
rtl/shell/cfy_enc_transform.sv
rtl/shell/cfy_enc_match.sv
rtl/shell/cfy_enc.sv
dv/unit/enc/tb_enc_top.sv
