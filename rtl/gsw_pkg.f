+incdir+include
pkg/gsw_pkg.sv
pkg/gsw_tlp_pkg.sv
pkg/gsw_dllp_pkg.sv
pkg/gsw_cfg_pkg.sv
pkg/gsw_core_pkg.sv
lib/gsw_rst_sync.sv
lib/gsw_ram_sp.sv
lib/gsw_ram_1r1w.sv
lib/gsw_fifo.sv
lib/gsw_rr_arb.sv
lib/gsw_wrr_arb.sv
