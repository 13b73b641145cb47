[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 16

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -I . svl_pkg.sv svl_regs.sv svl_regs_check.sv svl_regs_formal.sv --top svl_regs_formal -G P=4
prep -top svl_regs_formal
async2sync

[files]
../rtl/svl_pkg.sv
../rtl/common/svl_assert.svh
../rtl/regs/svl_regs.sv
svl_regs_check.sv
svl_regs_formal.sv
