[tasks]
ren_tags
ren_maps
ren_recover
ren_reach

[options]
ren_tags: mode bmc
ren_tags: depth 9
ren_maps: mode prove
ren_maps: depth 2
ren_recover: mode prove
ren_recover: depth 6
ren_reach: mode cover
ren_reach: depth 10

[engines]
ren_tags: abc bmc3
ren_maps: smtbmc bitwuzla
ren_recover: smtbmc yices
ren_reach: smtbmc yices

[script]
ren_tags: read_slang --unroll-limit=100000 -f ren_files.f --top pyr_ren_formal_top -DPYR_REN_FORMAL_TAGS -DPYR_FORMAL_LEMMAS -GOP_BITS=1
ren_maps: read_slang --unroll-limit=100000 -f ren_files.f --top pyr_ren_formal_top -DPYR_REN_FORMAL_MAPS -DPYR_FORMAL_LEMMAS -GOP_BITS=1 --blackboxed-module pyr_ren_out --blackboxed-module pyr_ren_ready
ren_recover: read_slang --unroll-limit=100000 -f ren_files.f --top pyr_ren_formal_top -DPYR_REN_FORMAL_RECOVER -DPYR_FORMAL_LEMMAS -GOP_BITS=1
ren_reach: read_slang --unroll-limit=100000 -f ren_files.f --top pyr_ren_formal_top -DPYR_REN_FORMAL_REACH -GOP_BITS=1
prep -top pyr_ren_formal_top
ren_maps: cutpoint -blackbox
setundef -anyseq

[files]
ren_files.f
