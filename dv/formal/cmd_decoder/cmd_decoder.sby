[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 12

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL sby_pkg.sv sby_cmd_decoder.sv sby_cmd_decoder_check.sv fv_cmd_decoder.sv --top fv_cmd_decoder
prep -top fv_cmd_decoder

[files]
../../../rtl/sby_pkg.sv
../../../rtl/sby_cmd_decoder.sv
../../../rtl/sby_cmd_decoder_check.sv
fv_cmd_decoder.sv
