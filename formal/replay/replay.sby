[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 40

[engines]
prove: abc pdr
cover: smtbmc boolector

[script]
read_slang --top jpm_ftx_formal jpm_pkg.sv ram_free.sv jpm_secded_enc.sv jpm_secded_dec.sv jpm_crc16.sv jpm_crc64.sv jpm_ftx.sv jpm_ftx_formal.sv
prep -top jpm_ftx_formal

[files]
../../rtl/pkg/jpm_pkg.sv
ram_free.sv
../../rtl/common/jpm_secded_enc.sv
../../rtl/common/jpm_secded_dec.sv
../../rtl/link/jpm_crc16.sv
../../rtl/link/jpm_crc64.sv
../../rtl/link/jpm_ftx.sv
jpm_ftx_formal.sv
