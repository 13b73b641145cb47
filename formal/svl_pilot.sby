[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 24

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -I . svl_pkg.sv svl_pilot_lock.sv svl_pilot_lock_check.sv svl_pilot_lock_formal.sv --top svl_pilot_lock_formal -G P=4
prep -top svl_pilot_lock_formal
async2sync

[files]
../rtl/svl_pkg.sv
../rtl/common/svl_assert.svh
../rtl/pilot/svl_pilot_lock.sv
svl_pilot_lock_check.sv
svl_pilot_lock_formal.sv
