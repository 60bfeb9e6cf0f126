`verilator_config
// A unit laid out alone leaves the interface fields that only its neighbours read unused
lint_off -rule UNUSEDSIGNAL -file "*rtl/thy_*_if.sv"

// Coincidence processor units: each laid out alone leaves the fields it
// neither drives nor reads unconnected in its interfaces
lint_off -rule UNUSEDSIGNAL -file "*rtl/coin/thy_coin_*_if.sv"
// The delayed unit's placed time feeds only its bound checker
lint_off -rule UNUSEDSIGNAL -file "*rtl/coin/thy_coin_delay.sv" -match "*placed_time*"

// Histogrammer units
// A unit laid out alone leaves the link fields that only its neighbours read unused
lint_off -rule UNUSEDSIGNAL -file "*rtl/hist/thy_hist_*_if.sv"
