`verilator_config
// A unit laid out alone leaves the interface fields that only its neighbours read unused
lint_off -rule UNUSEDSIGNAL -file "*rtl/thy_*_if.sv"
