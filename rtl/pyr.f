+incdir+rtl
rtl/pyr_flush.v
rtl/pyr_iq_free.v
rtl/pyr_iq_slot.v
rtl/pyr_bank_ram.v
rtl/pyr_prf.v
rtl/pyr_iq.v
rtl/pyr_sched_age.v
rtl/pyr_sched_bcast.v
rtl/pyr_sched_wake.v
rtl/pyr_sched_guard.v
rtl/pyr_sched_bind.v
rtl/pyr_sched.v
rtl/pyr_arb_read.v
rtl/pyr_arb_write.v
rtl/pyr_arb_fill.v
rtl/pyr_arb.v
rtl/pyr_repair.v
rtl/pyr_byp_port.v
rtl/pyr_byp_fill.v
rtl/pyr_byp_operand.v
rtl/pyr_byp.v
rtl/pyr_top.v
