// Rename engine widths and encodings
//
// Included inside every module body of the rename engine after its parameter
// list. Every module carries the full parameter set of pyr_rename so that
// these derivations agree.

// Width of an index over n things, at least one bit
function integer pyr_ren_index_bits;
  input integer count;
  begin
    pyr_ren_index_bits = (count > 1) ? $clog2(count) : 1;
  end
endfunction

// Field widths
localparam THREAD_BITS = pyr_ren_index_bits(THREADS);
localparam AREG_BITS = $clog2(AREGS);
localparam TAG_BITS = $clog2(PREGS);
localparam CLASS_BITS = 2;
localparam SLOT_BITS = $clog2(WIDTH);
localparam COUNT_BITS = $clog2(WIDTH + 1);
localparam MAP_BITS = AREGS * TAG_BITS;

// Rename log, indexed by the ROB id without its wrap bit
localparam LOG_BITS = ROB_BITS - 1;
localparam LOG_DEPTH = 1 << LOG_BITS;
localparam IN_FLIGHT = LOG_DEPTH - 1;

// Checkpoint ring of each thread
localparam CKPT_BITS = pyr_ren_index_bits(CKPTS);

// Free list: every tag outside the reset map of the threads
localparam FREE_DEPTH = PREGS - THREADS * AREGS;
localparam FREE_COUNT_BITS = $clog2(FREE_DEPTH + 1);

// Free list push lanes: commit releases, then recovery releases
localparam CMT_LANES = WIDTH;
localparam REC_LANES = 2 * WIDTH;

// Output queue depth in groups, behind the source-ready stage
localparam OUT_GROUPS = 3;
localparam OUT_COUNT_BITS = $clog2(OUT_GROUPS + 1);
