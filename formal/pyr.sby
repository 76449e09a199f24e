[tasks]
read
write
cmpl
kill
guard
progress
reach

[options]
vcd_sim on
read: mode prove
read: depth 10
write: mode prove
write: depth 10
cmpl: mode prove
cmpl: depth 4
kill: mode prove
kill: depth 10
guard: mode prove
guard: depth 6
progress: mode prove
progress: depth 47
reach: mode cover
reach: depth 30

[engines]
read: smtbmc yices
write: smtbmc yices
cmpl: smtbmc bitwuzla
kill: smtbmc yices
guard: smtbmc bitwuzla
progress: smtbmc yices
reach: smtbmc yices

[script]
read: read_slang --unroll-limit=100000 -f files.f --top pyr_formal_top -DPYR_FORMAL_READ -GROB_BITS=3
write: read_slang --unroll-limit=100000 -f files.f --top pyr_formal_top -DPYR_FORMAL_WRITE -DPYR_FORMAL_LEMMAS -DPYR_FORMAL_LEMMA_AGE -GROB_BITS=3
cmpl: read_slang --unroll-limit=100000 -f files.f --top pyr_formal_top -DPYR_FORMAL_CMPL -DPYR_FORMAL_TIME -DPYR_FORMAL_LEMMAS -DPYR_FORMAL_LEMMA_AGE -DPYR_FORMAL_LEMMA_QUEUE -DPYR_FORMAL_LEMMA_TABLE -DPYR_FORMAL_LEMMA_FILL -DPYR_FORMAL_LEMMA_FLIGHT -DPYR_FORMAL_LEMMA_STAGE -DPYR_FORMAL_LEMMA_TIME -GROB_BITS=3 --blackboxed-module pyr_sched_bcast
kill: read_slang --unroll-limit=100000 -f files.f --top pyr_formal_top -DPYR_FORMAL_KILL -GROB_BITS=3
guard: read_slang --unroll-limit=100000 -f files.f --top pyr_formal_top -DPYR_FORMAL_GUARD -DPYR_FORMAL_LEMMAS -DPYR_FORMAL_LEMMA_AGE -DPYR_FORMAL_LEMMA_QUEUE -DPYR_FORMAL_LEMMA_TABLE -DPYR_FORMAL_LEMMA_FILL -DPYR_FORMAL_LEMMA_FLIGHT -DPYR_FORMAL_LEMMA_STAGE -DPYR_FORMAL_LEMMA_GUARD -GROB_BITS=3 --blackboxed-module pyr_sched_bcast
progress: read_slang --unroll-limit=100000 -f guard.f --top pyr_formal_guard_top
reach: read_slang --unroll-limit=100000 -GGUARD_KILLS=1 -f files.f --top pyr_formal_top -DPYR_FORMAL_REACH -GROB_BITS=3
cmpl: cutpoint -blackbox
guard: cutpoint -blackbox
progress: prep -top pyr_formal_guard_top
read: prep -top pyr_formal_top
write: prep -top pyr_formal_top
cmpl: prep -top pyr_formal_top
kill: prep -top pyr_formal_top
guard: prep -top pyr_formal_top
reach: prep -top pyr_formal_top
setundef -anyseq

[files]
files.f
guard.f
