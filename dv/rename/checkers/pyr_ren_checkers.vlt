`verilator_config

// Every checker takes the full parameter set of pyr_rename and includes the
// shared definitions, so most leave some of it unused.
lint_off -rule UNUSEDPARAM -file "*dv/rename/checkers/*"

// The protocol and tag checkers step their own models in event order inside
// one clocked process. Nothing else reads that state at the clock edge.
lint_off -rule BLKSEQ -file "*dv/rename/checkers/pyr_ren_protocol_chk.sv"
lint_off -rule BLKSEQ -file "*dv/rename/checkers/pyr_ren_tag_chk.sv"

// Model indices are int and select from arrays narrower than 32 bits.
lint_off -rule UNUSEDSIGNAL -file "*dv/rename/checkers/*" -match "*Bits of *variable are not used*[31:*"
lint_off -rule UNUSEDSIGNAL -file "*dv/rename/checkers/*" -match "*Bits of signal are not used: 'index'[31:*"
