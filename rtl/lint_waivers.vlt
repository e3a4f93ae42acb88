`verilator_config
// Waivers for verilator -Wall, each with its reason.
// The synchronizer's last stage is the asynchronous reset of the core by
// design, while its earlier stages are plain flops of the same vector.
lint_off -rule SYNCASYNCNET -file "*rtl/common/qm_rst_sync.v"
