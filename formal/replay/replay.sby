[tasks]
pointers
deliver
cover

[options]
pointers: mode prove
deliver: mode prove
deliver: depth 3
cover: mode cover
cover: depth 40

[engines]
pointers: abc pdr
deliver: smtbmc yices
cover: smtbmc boolector

[script]
pointers: read_slang --top jpm_ftx_formal jpm_pkg.sv jpm_ftx_formal_pkg.sv ram_free.sv jpm_secded_enc.sv jpm_secded_dec.sv jpm_crc16.sv jpm_crc64.sv jpm_ftx.sv jpm_ftx_formal.sv
cover: read_slang --top jpm_ftx_formal jpm_pkg.sv jpm_ftx_formal_pkg.sv ram_free.sv jpm_secded_enc.sv jpm_secded_dec.sv jpm_crc16.sv jpm_crc64.sv jpm_ftx.sv jpm_ftx_formal.sv
deliver: read_slang --top jpm_ftx_formal -G KEPT_RAM=1 jpm_pkg.sv jpm_ftx_formal_pkg.sv ram_kept.sv jpm_secded_enc.sv jpm_secded_dec.sv jpm_crc16.sv jpm_crc64.sv jpm_ftx.sv jpm_ftx_formal.sv jpm_ftx_check.sv bind_check.sv
prep -top jpm_ftx_formal

[files]
../../rtl/pkg/jpm_pkg.sv
jpm_ftx_formal_pkg.sv
ram_free.sv
ram_kept.sv
../../rtl/common/jpm_secded_enc.sv
../../rtl/common/jpm_secded_dec.sv
../../rtl/link/jpm_crc16.sv
../../rtl/link/jpm_crc64.sv
../../rtl/link/jpm_ftx.sv
../check/jpm_ftx_check.sv
bind_check.sv
jpm_ftx_formal.sv
