`verilator_config

// the package carries every size and offset, and no single build reads all of them
lint_off -rule UNUSEDPARAM -file "rtl/ftb_pkg.sv"
lint_off -rule UNUSEDPARAM -file "rtl/ftb_raygen_pkg.sv"
lint_off -rule UNUSEDPARAM -file "rtl/ftb_hint_pkg.sv"
lint_off -rule UNUSEDPARAM -file "rtl/ftb_marcher_pkg.sv"

// the frame configuration is one struct broadcast to every unit, each reading its own fields
lint_off -rule UNUSEDSIGNAL -file "rtl/*.sv" -match "*'cfg_i'*"

// assertion macros name rst_ni in disable iff, which lint counts as a synchronous use of the reset
lint_off -rule SYNCASYNCNET -file "rtl/*.sv"

// the checks of the ray generator's pipelines compare an output with the inputs of up to 47 edges
// before, which is what $past keeps
lint_off -rule TICKCOUNT -file "rtl/ftb_raygen_*.sv"

// fill levels of queues that a unit does not need are left open on purpose
lint_off -rule PINCONNECTEMPTY -file "rtl/*.sv"

// compositor pipeline registers carry whole structs, of which a stage reads a part
// (the entry valid bit is consumed one stage earlier, the transmittance product's top
// bit lies above Q1.23, and token fields are read where the token is created)
lint_off -rule UNUSEDSIGNAL -file "rtl/ftb_compositor.sv" -match "*'entry_q'*"
lint_off -rule UNUSEDSIGNAL -file "rtl/ftb_compositor.sv" -match "*'l2_product'*"
lint_off -rule UNUSEDSIGNAL -file "rtl/ftb_compositor.sv" -match "*'l2_token'*"
lint_off -rule UNUSEDSIGNAL -file "rtl/ftb_compositor.sv" -match "*'acc_token_q'*"
