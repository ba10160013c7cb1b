`verilator_config

// Lint a file list with no top yet
// Until a top module exists every module of the list is a top of its own.
// Once the top exists, lint names it and this rule never fires.
lint_off -rule MULTITOP

// Package constants
// The package serves both tops and the register header, so each build leaves
// some of its constants unused.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/*"

// Discriminator pins
// In the continuous build each i_disc bit sets a catch cell of gr_trig
// without a clock and also enters a synchronizer of gr_tp as data. Both uses
// are meant, so the pin is flopped both ways.
lint_off -rule SYNCASYNCNET -file "*rtl/top/gr_cont_top.sv" -match "*'i_disc'*"
