rtl/mzg_pkg.sv
rtl/mzg_sums_pkg.sv
rtl/mzg_reset_sync.sv
rtl/mzg_crossing_sample.sv
rtl/mzg_control.sv
rtl/mzg_link_rx_lane.sv
rtl/mzg_link_rx.sv
rtl/mzg_aligner.sv
rtl/mzg_hold_entry.sv
rtl/mzg_calib.sv
rtl/mzg_pileup.sv
rtl/mzg_cluster.sv
rtl/mzg_recip_table.sv
rtl/mzg_recip.sv
rtl/mzg_feature_quot.sv
rtl/mzg_feature_window.sv
rtl/mzg_feature_lane.sv
rtl/mzg_feature.sv
rtl/mzg_cordic.sv
rtl/mzg_delay_line.sv
rtl/mzg_energy_sums.sv
rtl/mzg_jet_pkg.sv
rtl/mzg_jet_stream.sv
rtl/mzg_jet_energy.sv
rtl/mzg_jet_merge.sv
rtl/mzg_jet_finder.sv
rtl/mzg_model_copy.sv
rtl/mzg_model_scrub.sv
rtl/mzg_model_read.sv
rtl/mzg_model_store.sv
rtl/mzg_model_swap.sv
rtl/mzg_tree_engine.sv
rtl/mzg_sorter.sv
rtl/mzg_out_framer.sv
rtl/mzg_counters.sv
rtl/mzg_regfile.sv
rtl/mzg_ram_sp.sv
rtl/mzg_monitor_slot.sv
rtl/mzg_monitor.sv
rtl/mzg_top.sv
