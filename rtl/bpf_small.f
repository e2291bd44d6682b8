rtl/bpf_pkg.sv
rtl/objects/bpf_trig_table_pkg.sv
rtl/common/bpf_secded_pkg.sv
rtl/common/bpf_ram_1r1w.sv
rtl/common/bpf_secded_enc.sv
rtl/common/bpf_secded_dec.sv
rtl/common/bpf_ecc_ram.sv
rtl/common/bpf_crc32_64.sv
rtl/common/bpf_sync_2ff.sv
rtl/common/bpf_reset_sync.sv
rtl/engine/bpf_pu_tables_pkg.sv
rtl/engine/bpf_pu_lane.sv
rtl/engine/bpf_pu_alpha.sv
rtl/engine/bpf_pu_weight.sv
rtl/engine/bpf_region_sorter.sv
rtl/engine/bpf_cand_buffer.sv
rtl/engine/bpf_link_dr2.sv
rtl/engine/bpf_closest_match.sv
rtl/engine/bpf_tkcalo_linker.sv
rtl/engine/bpf_muem_linker.sv
rtl/engine/bpf_link_stage.sv
rtl/engine/bpf_region_engine.sv
rtl/ingress/bpf_timebase.sv
rtl/ingress/bpf_link_fsm.sv
rtl/ingress/bpf_link_lane.sv
rtl/ingress/bpf_event_buffer.sv
rtl/ingress/bpf_ingress.sv
rtl/control/bpf_reg_pkg.sv
rtl/control/bpf_apb_regs.sv
rtl/control/bpf_cfg_ctrl.sv
rtl/control/bpf_core_read_bridge.sv
rtl/control/bpf_register_block.sv
rtl/control/bpf_error_ctrl.sv
rtl/backend/bpf_merge_fifo.sv
rtl/backend/bpf_merge_node.sv
rtl/backend/bpf_global_sorter.sv
rtl/backend/bpf_output_buffer.sv
rtl/backend/bpf_output_framer.sv
rtl/regionizer/bpf_region_member.sv
rtl/regionizer/bpf_region_slots.sv
rtl/regionizer/bpf_regionizer.sv
rtl/vertex/bpf_vertex_histogram.sv
rtl/vertex/bpf_vertex_window_max.sv
rtl/vertex/bpf_vertex_divider.sv
rtl/vertex/bpf_vertex_finder.sv
rtl/objects/bpf_object_cordic.sv
rtl/objects/bpf_object_met.sv
rtl/objects/bpf_jet_cone.sv
rtl/objects/bpf_jet_finder.sv
rtl/objects/bpf_jet_sorter.sv
rtl/objects/bpf_tau_decide.sv
rtl/objects/bpf_tau_sorter.sv
rtl/objects/bpf_object_stage.sv
rtl/bpf_top.sv
