// The wrap test preloads the counters with force, which Verilator reports as
// a second driver of their always_ff.
-Wno-MULTIDRIVEN
