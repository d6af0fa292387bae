`verilator_config

// Packages hold the constants of every unit, and one build need not use them all.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/*"

// Names such as abort only collide with C++ inside the generated model, where Verilator renames them.
lint_off -rule SYMRSVDWORD

// The load, psum-write and PPU-write ports of the buffer only write, so their read returns stay open.
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/bz_top.sv" -match "*glb_r*"
