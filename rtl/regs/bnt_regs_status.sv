// First read stage of the fixed and read-only status registers.
module bnt_regs_status
  import bnt_pkg::*;
  import bnt_cfg_pkg::*;
  import bnt_regs_pkg::*;
(
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_sample,  // read cycle: take the value of i_word
    input  word_addr_t              i_word,
    /* verilator lint_off UNUSEDSIGNAL */  // the mode fields and nt_busy are used in bnt_regs
    input  status_t                 i_status,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                    i_mode_busy,
    input  logic                    i_mode_done,
    input  mode_e                   i_mode_active,
    input  logic       [IRQ_W-1:0]  i_irq_status,
    input  logic       [EPOCH_W-1:0] i_epoch,
    input  tod_t                    i_snap_tod,
    input  rtime_t                  i_snap_res,
    input  logic                    i_nt_busy,
    output logic       [      31:0] o_value  // 0 unless i_word was a status register
);

  localparam int PATH_A = 0;
  localparam int PATH_B = 1;

  logic       [31:0] value;
  logic       [31:0] value_r;
  nt_result_t        result;

  assign result = i_status.nt_result;

  // Every address matches at most one source, so the mux is a flat AND-OR.
  always_comb begin
    value = '0;
    unique case (i_word)
      word(ADDR_ID): value = ID_VALUE;
      word(ADDR_VERSION): value = VERSION_VALUE;
      word(ADDR_MODE_STATUS): value = {26'h0, i_mode_active, 2'b00, i_mode_done, i_mode_busy};
      word(ADDR_PORT_STATUS): value = {27'h0, i_status.reboot_hold, 2'b00, i_status.link_up};
      word(ADDR_TB_SNAP_SEC_LO): value = i_snap_tod.sec[31:0];
      word(ADDR_TB_SNAP_SEC_HI): value = {16'h0, i_snap_tod.sec[SEC_W-1:32]};
      word(ADDR_TB_SNAP_NS): value = {2'b00, i_snap_tod.ns};
      word(ADDR_TB_SNAP_SUBNS): value = {16'h0, i_snap_tod.subns};
      word(ADDR_TB_SNAP_RES_LO): value = i_snap_res[31:0];
      word(ADDR_TB_SNAP_RES_HI): value = i_snap_res[63:32];
      word(ADDR_TB_EPOCH): value = 32'(i_epoch);
      word(ADDR_IRQ_STATUS): value = 32'(i_irq_status);
      word(ADDR_PDELAY_STATUS): value = 32'(i_status.link_delay_valid);
      word(ADDR_A_LINK_DELAY): value = 32'(i_status.link_delay[0]);
      word(ADDR_B_LINK_DELAY): value = 32'(i_status.link_delay[1]);
      word(ADDR_PTP_STATUS):
      value = {
        13'h0,
        i_status.holdover,
        i_status.servo_lock,
        i_status.bmca.gm_valid,
        5'h0,
        i_status.bmca.state[PORT_C],
        1'b0,
        i_status.bmca.state[PORT_B],
        1'b0,
        i_status.bmca.state[PORT_A]
      };
      word(ADDR_GM_ID_LO): value = i_status.bmca.gm_id[31:0];
      word(ADDR_GM_ID_HI): value = i_status.bmca.gm_id[63:32];
      word(ADDR_PARENT_ID_LO): value = i_status.bmca.parent_port_id[47:16];
      word(ADDR_PARENT_ID_HI): value = i_status.bmca.parent_port_id[79:48];
      word(ADDR_PARENT_PORT): value = 32'(i_status.bmca.parent_port_id[15:0]);
      word(ADDR_A_OFFSET): value = i_status.path_offset[PORT_A];
      word(ADDR_B_OFFSET): value = i_status.path_offset[PORT_B];
      word(ADDR_C_OFFSET): value = i_status.path_offset[PORT_C];
      word(ADDR_ADDEND_FRAC_NOW): value = i_status.addend_frac;
      word(ADDR_ADDEND_INT_NOW): value = 32'(i_status.addend_int);
      word(ADDR_NT_STATUS):
      value = {
        10'h0,
        result.seen[PATH_B],
        result.seen[PATH_A],
        result.alive[PATH_B],
        result.alive[PATH_A],
        result.node_type,
        result.index,
        6'h0,
        result.found,
        i_nt_busy
      };
      word(ADDR_NT_MAC_LO): value = result.mac[31:0];
      word(ADDR_NT_MAC_HI): value = 32'(result.mac[MAC_W-1:32]);
      word(ADDR_NT_COUNT_A): value = result.count[PATH_A];
      word(ADDR_NT_COUNT_B): value = result.count[PATH_B];
      word(ADDR_NT_AGE_A): value = 32'(result.age[PATH_A]);
      word(ADDR_NT_AGE_B): value = 32'(result.age[PATH_B]);
      word(ADDR_NODE_COUNT): value = 32'(i_status.node_count);
      word(ADDR_PROXY_COUNT): value = 32'(i_status.proxy_count);
      default: ;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      value_r <= '0;
    end else if (i_sample) begin
      value_r <= value;
    end
  end

  assign o_value = value_r;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_value_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_sample |=> $stable(o_value));
`endif

endmodule
