[tasks]
w8
w13
w64

[options]
mode prove
depth 1

[engines]
abc pdr

[script]
w8: read_slang --top jpm_secded_formal -G DATA_W=8 jpm_pkg.sv jpm_secded_enc.sv jpm_secded_dec.sv jpm_secded_formal.sv
w13: read_slang --top jpm_secded_formal -G DATA_W=13 jpm_pkg.sv jpm_secded_enc.sv jpm_secded_dec.sv jpm_secded_formal.sv
w64: read_slang --top jpm_secded_formal -G DATA_W=64 -G ANY_DATA=0 jpm_pkg.sv jpm_secded_enc.sv jpm_secded_dec.sv jpm_secded_formal.sv
prep -top jpm_secded_formal

[files]
../../rtl/pkg/jpm_pkg.sv
../../rtl/common/jpm_secded_enc.sv
../../rtl/common/jpm_secded_dec.sv
jpm_secded_formal.sv
