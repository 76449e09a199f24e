+incdir+rtl
rtl/pyr_ren_dep_search.v
rtl/pyr_ren_dep_rank.v
rtl/pyr_ren_dep.v
rtl/pyr_ren_free.v
rtl/pyr_ren_map_write.v
rtl/pyr_ren_map.v
rtl/pyr_ren_ckpt.v
rtl/pyr_ren_log_read.v
rtl/pyr_ren_log_seq.v
rtl/pyr_ren_log_grant.v
rtl/pyr_ren_log_pick.v
rtl/pyr_ren_log_flush.v
rtl/pyr_ren_log_take.v
rtl/pyr_ren_log.v
rtl/pyr_ren_ready.v
rtl/pyr_ren_out.v
rtl/pyr_rename.v
