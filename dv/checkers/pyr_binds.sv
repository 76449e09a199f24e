// Checker binds

`define PYR_CHECK_PARAMS \
    .THREADS(THREADS), \
    .PREGS(PREGS), \
    .BANKS(BANKS), \
    .READ_PORTS(READ_PORTS), \
    .WRITE_PORTS(WRITE_PORTS), \
    .ISSUE_WIDTH(ISSUE_WIDTH), \
    .DATA_BITS(DATA_BITS), \
    .IQ_ENTRIES(IQ_ENTRIES), \
    .IQ_THREAD_CAP(IQ_THREAD_CAP), \
    .LAT_ALU(LAT_ALU), \
    .LAT_MUL(LAT_MUL), \
    .LAT_LOAD(LAT_LOAD), \
    .BYPASS_SKIP(BYPASS_SKIP), \
    .READ_SHARE(READ_SHARE), \
    .PORT_CLASSES(PORT_CLASSES), \
    .ROB_BITS(ROB_BITS), \
    .OP_BITS(OP_BITS), \
    .GUARD_KILLS(GUARD_KILLS), \
    .GUARD_WAIT(GUARD_WAIT)

// The bypass checker also takes the producer slots of pyr_byp
`define PYR_BYP_CHECK_PARAMS \
    `PYR_CHECK_PARAMS, \
    .DUE_SLOTS(DUE_SLOTS), \
    .DUE_ISSUE(DUE_ISSUE), \
    .DUE_LATE_ISSUE(DUE_LATE_ISSUE)

// Port handshakes, issue and completion
bind pyr_top pyr_top_chk #(`PYR_CHECK_PARAMS) u_top_chk (.*);

// Fill buffer, claims and fill-lane writes
bind pyr_top pyr_fill_chk #(`PYR_CHECK_PARAMS) u_fill_chk (.*);

// Writes only for micro-ops past their read stage
bind pyr_top pyr_write_chk #(`PYR_CHECK_PARAMS) u_write_chk (.*);

// Progress of each thread's watched micro-op
bind pyr_top pyr_progress_chk #(`PYR_CHECK_PARAMS) u_progress_chk (.*);

// Progress guard inputs, span and bound, counting a flush as leaving
bind pyr_sched pyr_guard_chk #(`PYR_CHECK_PARAMS) u_guard_chk (.*);

// Issue group members removed by the flush of their select cycle
bind pyr_sched pyr_drop_chk #(`PYR_CHECK_PARAMS) u_drop_chk (.*);

// One producer per port in each cycle of the bypass skip compare
bind pyr_byp pyr_byp_chk #(`PYR_BYP_CHECK_PARAMS) u_byp_chk (.*);

// Bank read ports of the read stage
bind pyr_arb pyr_bank_read_chk #(`PYR_CHECK_PARAMS) u_bank_read_chk (.*);

// Bank write ports
bind pyr_top pyr_bank_write_chk #(`PYR_CHECK_PARAMS) u_bank_write_chk (.*);

// Every register file write, handed to the reference model
bind pyr_prf pyr_write_mon #(`PYR_CHECK_PARAMS) u_write_mon (.*);

// Cover points
bind pyr_top pyr_cover #(`PYR_CHECK_PARAMS) u_cover (.*);

`undef PYR_BYP_CHECK_PARAMS
`undef PYR_CHECK_PARAMS
