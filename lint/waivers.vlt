// ============================================================================
// waivers.vlt : Verilator lint waivers, each with its reason
// ============================================================================
`verilator_config

// Broadcast schedule and line context: each unit reads only the fields it uses
lint_off -rule UNUSEDSIGNAL -file "*/rtl/*" -match "*'i_sched'*"
lint_off -rule UNUSEDSIGNAL -file "*/rtl/*" -match "*'i_ctx'*"
lint_off -rule UNUSEDSIGNAL -file "*/rtl/*" -match "*'i_seg'*"

// A RAM without a walker has no sweep end
lint_off -rule UNUSEDSIGNAL -file "*/rtl/prim/ino_edac_ram.sv" -match "*'i_sweep_last'*"

// Band addresses are six bits wide for the largest build
lint_off -rule UNUSEDSIGNAL -file "*/rtl/coef/ino_coef_bank.sv" -match "*'i_mu_addr'*"
lint_off -rule UNUSEDSIGNAL -file "*/rtl/coef/ino_coef_bank.sv" -match "*'i_fact_mu_addr'*"

// Outputs of shared primitives that an instance has no use for stay open
lint_off -rule PINCONNECTEMPTY -file "*/rtl/*"

// Step units of the factorization engine take the full common port list so
// the engine connects them alike, and a unit that reads neither the work RAM
// nor the row cache leaves those inputs open
lint_off -rule UNUSEDSIGNAL -file "*/rtl/factor/ino_factor_*.sv" -match "*'i_ram_rvalid'*"
lint_off -rule UNUSEDSIGNAL -file "*/rtl/factor/ino_factor_*.sv" -match "*'i_ram_rdata'*"
lint_off -rule UNUSEDSIGNAL -file "*/rtl/factor/ino_factor_*.sv" -match "*'i_cache_rdata'*"

// Units take the full build-parameter list so the top connects them alike
lint_off -rule UNUSEDPARAM -file "*/rtl/stats/*" -match "*'BLOCK_LINES'*"
lint_off -rule UNUSEDPARAM -file "*/rtl/stats/*" -match "*'WINDOW_BLOCKS'*"

// Observation outputs with no reader at the top: the corrected-event pulse of
// the error log (corrections raise no interrupt), the flag count of the
// record former (the summary record carries it), the live block count of
// the ring window (the engine takes the window mask instead) and the active
// window mask of segment 0 (the record former takes every segment's)
lint_off -rule UNUSEDSIGNAL -file "*/rtl/top/ino_rxd_top.sv" -match "*'err_corr'*"
lint_off -rule UNUSEDSIGNAL -file "*/rtl/top/ino_rxd_top.sv" -match "*'active_window'*"
lint_off -rule UNUSEDSIGNAL -file "*/rtl/top/ino_rxd_top.sv" -match "*'line_flags'*"
lint_off -rule UNUSEDSIGNAL -file "*/rtl/top/ino_rxd_top.sv" -match "*'win_blocks'*"

// Read through the package import in ino_ram_sp, which Verilator does not
// count as a use of the package parameter
lint_off -rule UNUSEDPARAM -file "*/rtl/prim/ino_ram_pkg.sv" -match "*'RAM_FLOP_MAX_BITS'*"

// The reset reaches only the triplicated read selects of a macro tiling,
// and a RAM kept in flops has none
lint_off -rule UNUSEDSIGNAL -file "*/rtl/prim/ino_ram_sp.sv" -match "*'i_rst_n'*"

// Check bits of a read are kept only for the write-back, which RAMs built
// without it leave out
lint_off -rule UNUSEDSIGNAL -file "*/rtl/prim/ino_edac_ram.sv" -match "*'read_check'*"

// Matched-filter formats of the package, for units that the top level does
// not instantiate yet
lint_off -rule UNUSEDPARAM -file "*/rtl/pkg/ino_pkg.sv" -match "*'SIG_W'*"
lint_off -rule UNUSEDPARAM -file "*/rtl/pkg/ino_pkg.sv" -match "*'MF_ACC_W'*"
