// Formal property binds

`define PYR_FORMAL_PARAMS \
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

`ifdef PYR_FORMAL_READ
bind pyr_arb pyr_formal_read #(`PYR_FORMAL_PARAMS) u_formal_read (.*);
`endif

`ifdef PYR_FORMAL_WRITE
bind pyr_byp pyr_formal_write #(`PYR_FORMAL_PARAMS) u_formal_write (.*);
`endif

`ifdef PYR_FORMAL_KILL
bind pyr_top pyr_formal_kill #(`PYR_FORMAL_PARAMS) u_formal_kill (.*);
`endif

`ifdef PYR_FORMAL_GUARD
bind pyr_sched pyr_formal_guard #(`PYR_FORMAL_PARAMS) u_formal_guard (.*);
`endif

`ifdef PYR_FORMAL_PROGRESS
bind pyr_sched pyr_formal_progress #(`PYR_FORMAL_PARAMS) u_formal_progress (.*);
`endif

`undef PYR_FORMAL_PARAMS
