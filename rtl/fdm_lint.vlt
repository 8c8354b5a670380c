`verilator_config
// Project-wide Verilator waivers, each with its reason.

// Reset inputs also feed fdm_sync level synchronizers into the other domains (how a
// domain sees another's reset), and every assertion samples its reset in disable iff.
lint_off -rule SYNCASYNCNET

// The package carries both shipped configurations; no one configuration uses every
// constant.
lint_off -rule UNUSEDPARAM -file "*/fdm_pkg.sv"
// The generated register-map package is the whole table; a unit uses only the entries
// it decodes (ChStride, for one, is software's).
lint_off -rule UNUSEDPARAM -file "*/fdm_regs_pkg.sv"
