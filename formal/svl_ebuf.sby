[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 12
cover: mode cover
cover: depth 30

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -I . svl_pkg.sv svl_ebuf.sv svl_ebuf_check.sv svl_ebuf_formal.sv --top svl_ebuf_formal -G P=4
prep -top svl_ebuf_formal
async2sync

[files]
../rtl/svl_pkg.sv
../rtl/common/svl_assert.svh
../rtl/timing/svl_ebuf.sv
svl_ebuf_check.sv
svl_ebuf_formal.sv
