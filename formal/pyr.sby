[tasks]
read
write
cmpl
guard
reach

[options]
read: mode prove
read: depth 10
write: mode bmc
write: depth 15
cmpl: mode bmc
cmpl: depth 11
guard: mode bmc
guard: depth 19
reach: mode cover
reach: depth 26

[engines]
smtbmc yices

[script]
read: read_slang --unroll-limit=100000 -f files.f --top pyr_formal_top -DPYR_FORMAL_READ -GROB_BITS=3
write: read_slang --unroll-limit=100000 -f files.f --top pyr_formal_top -DPYR_FORMAL_WRITE -GROB_BITS=3
cmpl: read_slang --unroll-limit=100000 -f files.f --top pyr_formal_top -DPYR_FORMAL_CMPL -GROB_BITS=3
guard: read_slang --unroll-limit=100000 -f files.f --top pyr_formal_top -DPYR_FORMAL_PROGRESS -GROB_BITS=3 -GGUARD_KILLS=1
reach: read_slang --unroll-limit=100000 -f files.f --top pyr_formal_top -DPYR_FORMAL_REACH -GROB_BITS=3 -GGUARD_KILLS=1
prep -top pyr_formal_top
setundef -anyseq

[files]
files.f
