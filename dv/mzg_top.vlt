`verilator_config

// Every unit of the block is compiled once, as a model of its own, and is not inlined into
// mzg_top. The inlined copies of the repeated units made a third of the C++ of a whole-block bench.
no_inline -module "mzg_aligner"
no_inline -module "mzg_calib"
no_inline -module "mzg_cluster"
no_inline -module "mzg_control"
no_inline -module "mzg_cordic"
no_inline -module "mzg_counters"
no_inline -module "mzg_crossing_sample"
no_inline -module "mzg_delay_line"
no_inline -module "mzg_energy_sums"
no_inline -module "mzg_feature"
no_inline -module "mzg_feature_lane"
no_inline -module "mzg_feature_quot"
no_inline -module "mzg_feature_window"
no_inline -module "mzg_jet_energy"
no_inline -module "mzg_jet_finder"
no_inline -module "mzg_jet_merge"
no_inline -module "mzg_jet_stream"
no_inline -module "mzg_link_rx"
no_inline -module "mzg_link_rx_lane"
no_inline -module "mzg_model_copy"
no_inline -module "mzg_model_read"
no_inline -module "mzg_model_scrub"
no_inline -module "mzg_model_store"
no_inline -module "mzg_model_swap"
no_inline -module "mzg_monitor"
no_inline -module "mzg_monitor_slot"
no_inline -module "mzg_out_framer"
no_inline -module "mzg_pileup"
no_inline -module "mzg_ram_sp"
no_inline -module "mzg_recip"
no_inline -module "mzg_recip_table"
no_inline -module "mzg_regfile"
no_inline -module "mzg_reset_sync"
no_inline -module "mzg_sorter"
no_inline -module "mzg_tree_engine"
