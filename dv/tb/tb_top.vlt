`verilator_config

// The coverage build compiles a copy of the testbench whose tasks are marked
// not to be inlined. Those tasks drive and read module signals, which is legal
// in SystemVerilog and is flagged only because of the marking.
lint_off -rule IMPURE -file "*/dv/tb/*"
lint_off -rule IMPURE -file "*/dv/random/*"

// Test tasks set their checker flags with blocking writes, and the checkers
// clear them with nonblocking writes. The mix is refused once the tasks are
// out of line, though it was accepted inside the initial block.
lint_off -rule BLKANDNBLK -file "*/dv/tb/*"
lint_off -rule BLKANDNBLK -file "*/dv/random/*"
