`verilator_config
// Only rtl/ is measured, so the testbenches carry no line or branch counters.
// Their cover properties stay.
coverage_off -file "dv/*"
