// =============================================================================
// coverage.vlt : Verilator coverage settings of every model of make test
// =============================================================================

`verilator_config

// The twiddle ROM is a generated constant table, whose entries the twiddle
// tests check one by one against its generator. Its case arms hold no logic,
// and with a counter in each arm Verilator can no longer turn the case into a
// table, so it carries no counters.
coverage_off -file "*/rtl/fft/dgn_fft_twiddle_rom.sv"
