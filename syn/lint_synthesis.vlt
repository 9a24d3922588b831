`verilator_config

// signals read only by assertions go unused once SYNTHESIS drops the assertions, and the plain
// view of the same build already checks every signal
lint_off -rule UNUSEDSIGNAL
