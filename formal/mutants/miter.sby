[tasks]
run
reset

[options]
mode prove
run: depth 2
reset: depth 1

[engines]
smtbmc bitwuzla

[script]
read_rtlil miter.il
cd @TOP@_miter
delete -port w:held_i
run: connect -set held_i 1'b0
reset: connect -set held_i 1'b1
cd
async2sync

[files]
@DESIGN@
