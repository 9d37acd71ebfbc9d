rtl/lib/mzp_sram_pkg.sv
rtl/lib/mzp_secded_enc.sv
rtl/lib/mzp_secded_dec.sv
rtl/lib/mzp_sram_1p_tile.sv
rtl/lib/mzp_sram_2p_tile.sv
rtl/lib/mzp_ram_sp_store.sv
rtl/lib/mzp_ram_tp_store.sv
rtl/lib/mzp_ram_maint.sv
rtl/lib/mzp_ram_sp.sv
rtl/lib/mzp_ram_tp.sv
rtl/lib/mzp_fifo.sv
rtl/lib/mzp_fifo_ram.sv
rtl/lib/mzp_skid.sv
rtl/lib/mzp_rst_sync.sv
rtl/lib/mzp_rr_pick.sv
