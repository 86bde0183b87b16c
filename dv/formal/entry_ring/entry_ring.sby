[tasks]
prove
prove_view
cover

[options]
prove: mode prove
prove: depth 2
prove_view: mode prove
prove_view: depth 2
cover: mode cover
cover: depth 16

[engines]
prove: smtbmc bitwuzla
prove_view: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
prove: read_slang -D SYNTHESIS -D FORMAL sby_pkg.sv sby_entry_ring.sv fv_entry_ring.sv --top fv_entry_ring
prove_view: read_slang -D SYNTHESIS -D FORMAL -D FV_VIEW sby_pkg.sv sby_entry_ring.sv fv_entry_ring.sv --top fv_entry_ring
cover: read_slang -D SYNTHESIS -D FORMAL sby_pkg.sv sby_entry_ring.sv fv_entry_ring.sv --top fv_entry_ring
prep -top fv_entry_ring

[files]
../../../rtl/sby_pkg.sv
../../../rtl/sby_entry_ring.sv
fv_entry_ring.sv
