`timescale 1ps / 1ps

package tb_tests_pkg;

  import tb_pkg::*;
  import tb_env_pkg::*;
  import tb_ptp_pkg::*;
  import tb_clock_pkg::*;
  import tb_clock_gm_pkg::*;

  localparam bit [47:0] REMOTE_SA = 48'h0200_0000_1000;
  localparam bit [47:0] LOCAL_SA = 48'h0200_0000_2000;
  localparam bit [47:0] OTHER_DA = 48'h0200_0000_3000;
  localparam bit [47:0] BROADCAST = 48'hFFFF_FFFF_FFFF;
  localparam bit [47:0] GROUP_DA = 48'h0100_5E00_0001;

  `include "test_basic_danh.svh"
  `include "test_danp.svh"
  `include "test_classes.svh"
  `include "test_rx_errors.svh"
  `include "test_latency.svh"
  `include "test_backpressure.svh"
  `include "test_resets.svh"
  `include "test_corner.svh"
  `include "test_interlink.svh"
  `include "test_mode_change.svh"
  `include "test_hsr_modes.svh"
  `include "test_filter.svh"
  `include "test_hold.svh"
  `include "test_regs.svh"
  `include "test_reg_map.svh"
  `include "test_interlink_hsr.svh"
  `include "test_runts.svh"
  `include "test_line_rate.svh"
  `include "test_tail_drop.svh"
  `include "test_stall.svh"
  `include "test_seq_wrap.svh"
  `include "test_ts_pairing.svh"
  `include "test_proxy_filter.svh"
  `include "test_c_link_local.svh"
  `include "test_ptp_common.svh"
  `include "test_tc_residence.svh"
  `include "test_tc_two_step_fold.svh"
  `include "test_tc_one_step_cut.svh"
  `include "test_tc_step_inflight.svh"
  `include "test_tc_interlink_backpressure.svh"
  `include "test_tc_fu_lost.svh"
  `include "test_tc_fu_timeout.svh"
  `include "test_tc_ts_pairing.svh"
  `include "test_ptp_fu_per_port.svh"
  `include "test_ptp_pdelay_speeds.svh"
  `include "test_tc_tx_reset_report.svh"
  `include "test_ptp_latency.svh"
  `include "test_ptp_tuser_time.svh"
  `include "test_time_step.svh"
  `include "test_time_slew.svh"
  `include "test_time_pulses.svh"
  `include "test_servo_model.svh"
  `include "test_bmca_failover.svh"
  `include "test_bmca_topology.svh"
  `include "test_bmca_master.svh"
  `include "test_bmca_change.svh"
  `include "test_bmca_domain.svh"
  `include "test_servo_gm_interlink.svh"
  `include "test_bmca_redbox.svh"
  `include "test_node_table.svh"
  `include "test_ptp_sup_load.svh"
  `include "test_time_reaim.svh"
  `include "test_cut_underrun.svh"
  `include "test_cut_both_ways.svh"
  `include "test_cut_b_busy.svh"
  `include "test_cut_tx_reset.svh"
  `include "test_cut_buffer_full.svh"
  `include "test_ingress_ts.svh"
  `include "test_cut_reservation.svh"
  `include "test_cut_tx_reset_header.svh"
  `include "test_nt_resume.svh"
  `include "test_pdelay_tx_reset.svh"
  `include "test_tc_runt_reuse.svh"
  `include "test_reset_cover.svh"
  `include "test_pdelay_resp_drop.svh"
  `include "test_rx_reset_word.svh"
  `include "test_adm_ptp_reserve.svh"
  `include "test_sup_turn_pcp7.svh"
  `include "test_ingress_ts_interlink.svh"
  `include "test_reset_ptp_busy.svh"
  `include "test_bmca_compare.svh"
  `include "test_ptp_routes.svh"
  `include "test_tc_ctx_full.svh"
  `include "test_mode_pairs.svh"
  `include "test_classes_modes.svh"
  `include "test_lre_kinds.svh"
  `include "test_sup_held.svh"
  `include "test_interlink_beats.svh"
  `include "test_rct_pad.svh"
  `include "test_rx_er_preamble.svh"
  `include "test_mode_status_poll.svh"
  `include "test_sfd_min_gap.svh"
  `include "test_runt_flood.svh"
  `include "test_held_egress.svh"
  `include "test_held_refused_sync.svh"
  `include "test_held_tx_reset_sync.svh"
  `include "test_held_link_drop_sync.svh"
  `include "test_tx_reset_one_edge.svh"
  `include "test_tx_reset_short_burst.svh"
  `include "test_cut_disable_clear.svh"
  `include "test_cut_tx_reset_tail.svh"
  `include "test_cut_second_disable.svh"
  `include "test_cut_second_tx_reset.svh"

  function automatic tb_test create_test(string name);
    case (name)
      "basic_danh": begin
        test_basic_danh test = new();
        return test;
      end
      "danp": begin
        test_danp test = new();
        return test;
      end
      "classes_1000": begin
        test_classes test = new(SPEED_1000);
        return test;
      end
      "classes_100": begin
        test_classes test = new(SPEED_100);
        return test;
      end
      "classes_10": begin
        test_classes test = new(SPEED_10);
        return test;
      end
      "rx_errors": begin
        test_rx_errors test = new();
        return test;
      end
      "latency": begin
        test_latency test = new();
        return test;
      end
      "backpressure": begin
        test_backpressure test = new();
        return test;
      end
      "resets": begin
        test_resets test = new();
        return test;
      end
      "corner": begin
        test_corner test = new();
        return test;
      end
      "interlink": begin
        test_interlink test = new();
        return test;
      end
      "mode_change": begin
        test_mode_change test = new();
        return test;
      end
      "hsr_modes": begin
        test_hsr_modes test = new();
        return test;
      end
      "filter": begin
        test_filter test = new();
        return test;
      end
      "twin_hold": begin
        test_hold test = new();
        return test;
      end
      "regs": begin
        test_regs test = new();
        return test;
      end
      "reg_map": begin
        test_reg_map test = new();
        return test;
      end
      "interlink_hsr": begin
        test_interlink_hsr test = new();
        return test;
      end
      "runts": begin
        test_runts test = new();
        return test;
      end
      "node_line_rate": begin
        test_line_rate test = new();
        return test;
      end
      "node_tail_drop": begin
        test_tail_drop test = new();
        return test;
      end
      "node_stall": begin
        test_stall test = new();
        return test;
      end
      "node_seq_wrap": begin
        test_seq_wrap test = new();
        return test;
      end
      "node_ts_pairing": begin
        test_ts_pairing test = new();
        return test;
      end
      "sup_rx": begin
        test_sup_rx test = new();
        return test;
      end
      "nt_full": begin
        test_nt_full test = new();
        return test;
      end
      "nt_aging": begin
        test_nt_aging test = new();
        return test;
      end
      "sup_send_danh": begin
        test_sup_send test = new(MODE_DANH);
        return test;
      end
      "sup_send_danp": begin
        test_sup_send test = new(MODE_DANP);
        return test;
      end
      "sup_send_san": begin
        test_sup_send test = new(MODE_HSR_SAN);
        return test;
      end
      "sup_send_prp": begin
        test_sup_send test = new(MODE_HSR_PRP);
        return test;
      end
      "node_proxy_filter": begin
        test_proxy_filter test = new();
        return test;
      end
      "node_c_link_local": begin
        test_c_link_local test = new();
        return test;
      end
      "tc_residence_1000": begin
        test_tc_residence test = new(1000);
        return test;
      end
      "tc_residence_100": begin
        test_tc_residence test = new(100);
        return test;
      end
      "tc_two_step_fold": begin
        test_tc_two_step_fold test = new();
        return test;
      end
      "tc_one_step_cut": begin
        test_tc_one_step_cut test = new();
        return test;
      end
      "tc_step_inflight": begin
        test_tc_step_inflight test = new();
        return test;
      end
      "tc_interlink_backpressure": begin
        test_tc_interlink_backpressure test = new();
        return test;
      end
      "tc_fu_lost": begin
        test_tc_fu_lost test = new();
        return test;
      end
      "tc_fu_timeout": begin
        test_tc_fu_timeout test = new();
        return test;
      end
      "tc_ts_pairing": begin
        test_tc_ts_pairing test = new();
        return test;
      end
      "ptp_fu_per_port": begin
        test_ptp_fu_per_port test = new();
        return test;
      end
      "pdelay_speeds": begin
        test_ptp_pdelay_speeds test = new();
        return test;
      end
      "tc_tx_reset_report": begin
        test_tc_tx_reset_report test = new();
        return test;
      end
      "ptp_latency": begin
        test_ptp_latency test = new();
        return test;
      end
      "ptp_tuser_time": begin
        test_ptp_tuser_time test = new();
        return test;
      end
      "time_step": begin
        test_time_step test = new();
        return test;
      end
      "time_slew": begin
        test_time_slew test = new();
        return test;
      end
      "time_pulses": begin
        test_time_pulses test = new();
        return test;
      end
      "servo_model": begin
        test_servo_model test = new();
        return test;
      end
      "bmca_failover": begin
        test_bmca_failover test = new();
        return test;
      end
      "bmca_same_sender": begin
        test_bmca_same_sender test = new();
        return test;
      end
      "bmca_steps": begin
        test_bmca_steps test = new();
        return test;
      end
      "cut_both_ways": begin
        test_cut_both_ways test = new();
        return test;
      end
      "cut_b_busy": begin
        test_cut_b_busy test = new();
        return test;
      end
      "bmca_master": begin
        test_bmca_master test = new();
        return test;
      end
      "bmca_change": begin
        test_bmca_change test = new();
        return test;
      end
      "bmca_domain": begin
        test_bmca_domain test = new();
        return test;
      end
      "ptp_gm_interlink": begin
        test_servo_gm_interlink test = new();
        return test;
      end
      "bmca_redbox": begin
        test_bmca_redbox test = new();
        return test;
      end
      "ptp_sup_load": begin
        test_ptp_sup_load test = new();
        return test;
      end
      "time_reaim": begin
        test_time_reaim test = new();
        return test;
      end
      "cut_underrun": begin
        test_cut_underrun test = new();
        return test;
      end
      "cut_tx_reset": begin
        test_cut_tx_reset test = new();
        return test;
      end
      "cut_buffer_full": begin
        test_cut_buffer_full test = new();
        return test;
      end
      "ingress_ts_1000": begin
        test_ingress_ts test = new(SPEED_1000);
        return test;
      end
      "ingress_ts_100": begin
        test_ingress_ts test = new(SPEED_100);
        return test;
      end
      "ingress_ts_10": begin
        test_ingress_ts test = new(SPEED_10);
        return test;
      end
      "cut_reservation": begin
        test_cut_reservation test = new();
        return test;
      end
      "cut_tx_reset_header": begin
        test_cut_tx_reset_header test = new();
        return test;
      end
      "nt_resume": begin
        test_nt_resume test = new();
        return test;
      end
      "pdelay_tx_reset": begin
        test_pdelay_tx_reset test = new();
        return test;
      end
      "tc_runt_reuse": begin
        test_tc_runt_reuse test = new();
        return test;
      end
      "reset_cover": begin
        test_reset_cover test = new();
        return test;
      end
      "pdelay_resp_drop": begin
        test_pdelay_resp_drop test = new();
        return test;
      end
      "adm_ptp_reserve": begin
        test_adm_ptp_reserve test = new(192, 64);
        return test;
      end
      "adm_ptp_reserve_max": begin
        test_adm_ptp_reserve test = new(1023, 1023);
        return test;
      end
      "sup_turn_pcp7": begin
        test_sup_turn_pcp7 test = new();
        return test;
      end
      "irq_pins": begin
        test_irq_pins test = new();
        return test;
      end
      "irq_underrun": begin
        test_irq_underrun test = new();
        return test;
      end
      "rx_reset_before_word": begin
        test_rx_reset_word test = new();
        return test;
      end
      "ingress_ts_interlink": begin
        test_ingress_ts_interlink test = new();
        return test;
      end
      "reset_ptp_busy": begin
        test_reset_ptp_busy test = new();
        return test;
      end
      "bmca_compare": begin
        test_bmca_compare test = new();
        return test;
      end
      "bmca_timeout": begin
        test_bmca_timeout test = new();
        return test;
      end
      "ptp_routes": begin
        test_ptp_routes test = new();
        return test;
      end
      "tc_ctx_full": begin
        test_tc_ctx_full test = new();
        return test;
      end
      "irq_pins_node", "irq_pins_rx", "irq_pins_held", "irq_pins_grandmaster",
          "irq_pins_state_change", "irq_pins_servo_step", "irq_pins_underrun": begin
        test_irq_part test = new(name.substr(9, name.len() - 1));
        return test;
      end
      "mode_pairs": begin
        test_mode_pairs test = new();
        return test;
      end
      "classes_modes": begin
        test_classes_modes test = new();
        return test;
      end
      "rct_pad": begin
        test_rct_pad test = new();
        return test;
      end
      "lre_kinds": begin
        test_lre_kinds test = new();
        return test;
      end
      "sup_held_san": begin
        test_sup_held test = new(MODE_HSR_SAN);
        return test;
      end
      "sup_held_prp": begin
        test_sup_held test = new(MODE_HSR_PRP);
        return test;
      end
      "nt_emptied": begin
        test_nt_emptied test = new();
        return test;
      end
      "interlink_beats": begin
        test_interlink_beats test = new();
        return test;
      end
      "rx_er_preamble": begin
        test_rx_er_preamble test = new();
        return test;
      end
      "mode_status_poll": begin
        test_mode_status_poll test = new();
        return test;
      end
      "sfd_min_gap": begin
        test_sfd_min_gap test = new();
        return test;
      end
      "runt_flood": begin
        test_runt_flood test = new();
        return test;
      end
      "held_interlink": begin
        test_held_egress test = new(PORT_C);
        return test;
      end
      "held_ring_egress": begin
        test_held_egress test = new(PORT_B);
        return test;
      end
      "held_refused_sync": begin
        test_held_refused_sync test = new();
        return test;
      end
      "held_tx_reset_sync": begin
        test_held_tx_reset_sync test = new();
        return test;
      end
      "held_link_drop_sync": begin
        test_held_link_drop_sync test = new();
        return test;
      end
      "tx_reset_one_edge": begin
        test_tx_reset_one_edge test = new();
        return test;
      end
      "tx_reset_short_burst": begin
        test_tx_reset_short_burst test = new();
        return test;
      end
      "cut_disable_clear": begin
        test_cut_disable_clear test = new();
        return test;
      end
      "cut_tx_reset_tail": begin
        test_cut_tx_reset_tail test = new();
        return test;
      end
      "cut_second_disable": begin
        test_cut_second_disable test = new();
        return test;
      end
      "cut_second_tx_reset": begin
        test_cut_second_tx_reset test = new();
        return test;
      end
      default: return null;
    endcase
  endfunction

endpackage
