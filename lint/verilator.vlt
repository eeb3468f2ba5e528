`verilator_config

// Waivers for Verilator -Wall on the shipped file list. Each waiver names
// one rule and one file, and the comment above it gives the reason.
