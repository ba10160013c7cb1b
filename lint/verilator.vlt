`verilator_config

// Lint a file list with no top yet
// Until a top module exists every module of the list is a top of its own.
// Once the top exists, lint names it and this rule never fires.
lint_off -rule MULTITOP

// Package constants
// The package serves both tops and the register header, so each build leaves
// some of its constants unused.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/*"
