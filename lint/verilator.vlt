`verilator_config

// The package serves every unit, so each build leaves most of it unused
lint_off -rule UNUSEDPARAM -file "*rtl/tbt_pkg.sv"

// Macro columns are padded up to a whole macro, and the padding is never read
lint_off -rule UNUSEDSIGNAL -file "*rtl/tbt_ram_1r*_tiles.sv" -match "*row_rdata*"

// Unit size parameters keep the name of the package default they override
lint_off -rule VARHIDDEN -file "*rtl/tbt_*.sv" -match "*NUM_*"
lint_off -rule VARHIDDEN -file "*rtl/tbt_*.sv" -match "*REPLAY_*"

// Pair, session and epoch of a finished order do not change a position
lint_off -rule UNUSEDSIGNAL -file "*rtl/tbt_risk_pos.sv" -match "*ord_risk_done*"
// Occupancy of the event queues is not needed
lint_off -rule UNUSEDSIGNAL -file "*rtl/tbt_risk.sv" -match "*count*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/tbt_book_events.sv" -match "*event_count*"
// The datapath reads the whole instrument entry; only the limit fan-out uses the limits
lint_off -rule UNUSEDSIGNAL -file "*rtl/tbt_book.sv" -match "*s1_inst*"

// The synchronizer's last flop is the block's asynchronous reset by design
lint_off -rule SYNCASYNCNET -file "*rtl/tbt_reset_sync.sv"

// The event valid and ready vectors carry one bit per unit. Taken whole they look like a loop
// through the round-robin grant, which no single bit closes.
lint_off -rule UNOPTFLAT -file "*rtl/tbt_top.sv"
lint_off -rule UNOPTFLAT -file "*rtl/tbt_risk.sv" -match "*evt_valid*"

// The replay bit of a book message means nothing to a lane
lint_off -rule UNUSEDSIGNAL -file "*rtl/tbt_pair_lane.sv" -match "*book_lane_msg*"
// Risk fail reasons are reported in the risk gate's own event
lint_off -rule UNUSEDSIGNAL -file "*rtl/tbt_pair_lane_fsm.sv" -match "*risk_lane_result*"

// At the small proof sizes the body address carries more bits than the body RAM uses
lint_off -rule UNUSEDSIGNAL -file "*rtl/tbt_order_host.sv" -match "*build_host_body_addr*"
