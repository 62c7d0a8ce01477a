`verilator_config
coverage_off -file "dv/*"
coverage_off -file "rtl/macro/*"

// TESTBENCH TASKS
// The test tasks carry no_inline_task, so that each compiles as a coroutine of its own instead of
// being inlined into the one initial process that calls run_test(). They read and drive the
// testbench's signals, which Verilator reports as IMPURE. Each is called once per run.
lint_off -rule IMPURE
