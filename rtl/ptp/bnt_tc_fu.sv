// Follow_Up requests for Syncs that left a two-step egress port.
module bnt_tc_fu
  import bnt_pkg::*;
  import bnt_ptp_pkg::*;
  import bnt_tc_pkg::*;
(
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic           [NUM_EGRESS-1:0] i_report_valid,
    /* verilator lint_off UNUSEDSIGNAL */  // context, port, step flag and residence counter only
    input  egress_report_t [NUM_EGRESS-1:0] i_report,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                            i_ctx_free_valid,
    input  ptp_ctx_t                        i_ctx_free,
    // entry reads through the table's shared port
    output logic           [NUM_EGRESS-1:0] o_view_req,
    output ptp_ctx_t       [NUM_EGRESS-1:0] o_view_ctx,
    input  logic           [NUM_EGRESS-1:0] i_view_grant,
    input  logic           [NUM_EGRESS-1:0] i_view_valid,
    input  entry_view_t                     i_view,
    output logic           [NUM_EGRESS-1:0] o_wait_valid,  // entries read by a waiting report
    output ptp_ctx_t       [NUM_EGRESS-1:0] o_wait_ctx,
    // generator
    output logic                            o_gen_valid,
    input  logic                            i_gen_ready,
    output gen_req_t                        o_gen_req
);

  localparam int HALF_W = CF_W / 2;
  localparam int ITEM_W = $bits(fu_item_t);
  localparam int FIFO_COUNT_W = $clog2(FU_FIFO_DEPTH + 1);

  typedef logic [HALF_W-1:0] half_t;

  // ---------------------------------------------------------------------------
  // DECLARATIONS
  // ---------------------------------------------------------------------------
  logic      [NUM_EGRESS-1:0] r1_valid_r;
  logic      [NUM_EGRESS-1:0] r1_sent_r;  // read granted, answer awaited
  logic      [NUM_EGRESS-1:0] r1_answer;
  ptp_ctx_t  [NUM_EGRESS-1:0] r1_ctx_r;
  port_e     [NUM_EGRESS-1:0] r1_port_r;
  rtime_t    [NUM_EGRESS-1:0] r1_rtime_r;
  logic      [NUM_EGRESS-1:0] r1_drop;
  logic      [NUM_EGRESS-1:0] r1_go;
  logic      [NUM_EGRESS-1:0] r2_valid_r;
  port_e     [NUM_EGRESS-1:0] r2_port_r;
  sync_key_t [NUM_EGRESS-1:0] r2_key_r;
  ptp_ts_t   [NUM_EGRESS-1:0] r2_ts_r;
  logic      [NUM_EGRESS-1:0][7:0] r2_interval_r;
  half_t     [NUM_EGRESS-1:0] r2_cf_lo_r;
  logic      [NUM_EGRESS-1:0] r2_carry_r;
  half_t     [NUM_EGRESS-1:0] r2_base_hi_r;
  half_t     [NUM_EGRESS-1:0] r2_rtime_hi_r;
  fu_item_t  [NUM_EGRESS-1:0] push_item;

  logic      [NUM_EGRESS-1:0] fifo_full;
  logic      [NUM_EGRESS-1:0] fifo_empty;
  logic      [NUM_EGRESS-1:0] fifo_pop;
  fu_item_t  [NUM_EGRESS-1:0] fifo_head;

  logic      [    PORT_W-1:0] last_r;  // port served last
  logic                       pick_any;
  logic      [NUM_EGRESS-1:0] pick;  // one-hot
  fu_item_t                   head;
  logic                       out_load;
  logic                       gen_valid_r;
  gen_req_t                   gen_req_r;

  // ---------------------------------------------------------------------------
  // REPORT
  // ---------------------------------------------------------------------------
  // A cut-through Sync can leave before its own end, so the report reads the entry
  // again until it holds the origin. It also reads again while a fold of the entry is
  // in flight, so that it never takes the base from before the fold. It is dropped if
  // the Sync ended bad, or if the entry is freed meanwhile.
  always_comb begin
    for (int p = 0; p < NUM_EGRESS; p++) begin
      o_view_req[p] = r1_valid_r[p] && !r1_sent_r[p];
      o_view_ctx[p] = r1_ctx_r[p];
      r1_answer[p] = i_view_valid[p] && r1_sent_r[p];
      r1_drop[p] = (i_ctx_free_valid && (i_ctx_free == r1_ctx_r[p]))
          || (r1_answer[p] && (!i_view.owned || (i_view.in_port == PORT_LOCAL)
          || (i_view.msg_type != PTP_SYNC) || (i_view.origin_known && i_view.bad)));
      r1_go[p] = r1_valid_r[p] && r1_answer[p] && !r1_drop[p] && i_view.origin_known
          && i_view.ready;
    end
  end

  assign o_wait_valid = r1_valid_r;
  assign o_wait_ctx   = r1_ctx_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r1_valid_r <= '0;
      r1_sent_r  <= '0;
      r2_valid_r <= '0;
    end else begin
      for (int p = 0; p < NUM_EGRESS; p++) begin
        r1_valid_r[p] <= (i_report_valid[p] && i_report[p].two_step)
            || (r1_valid_r[p] && !r1_go[p] && !r1_drop[p]);
        if ((i_report_valid[p] && i_report[p].two_step) || r1_answer[p]) begin
          r1_sent_r[p] <= 1'b0;
        end else if (i_view_grant[p]) begin
          r1_sent_r[p] <= 1'b1;
        end
        r2_valid_r[p] <= r1_go[p];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < NUM_EGRESS; p++) begin
      if (i_report_valid[p] && i_report[p].two_step) begin
        r1_ctx_r[p]   <= i_report[p].ctx;
        r1_port_r[p]  <= i_report[p].port;
        r1_rtime_r[p] <= i_report[p].ts.rtime;
      end
      if (r1_go[p]) begin
        r2_port_r[p] <= r1_port_r[p];
        r2_key_r[p] <= i_view.key;
        r2_ts_r[p] <= i_view.origin;
        r2_interval_r[p] <= i_view.log_interval;
        {r2_carry_r[p], r2_cf_lo_r[p]} <= {1'b0, i_view.fu_base[HALF_W-1:0]}
            + {1'b0, r1_rtime_r[p][HALF_W-1:0]};
        r2_base_hi_r[p] <= i_view.fu_base[CF_W-1:HALF_W];
        r2_rtime_hi_r[p] <= r1_rtime_r[p][CF_W-1:HALF_W];
      end
    end
  end

  always_comb begin
    for (int p = 0; p < NUM_EGRESS; p++) begin
      push_item[p].port = r2_port_r[p];
      push_item[p].key = r2_key_r[p];
      push_item[p].ts = r2_ts_r[p];
      push_item[p].log_interval = r2_interval_r[p];
      push_item[p].cf = {
        r2_base_hi_r[p] + r2_rtime_hi_r[p] + HALF_W'(r2_carry_r[p]), r2_cf_lo_r[p]
      };
    end
  end

  // ---------------------------------------------------------------------------
  // QUEUES
  // ---------------------------------------------------------------------------
  for (genvar p = 0; p < NUM_EGRESS; p++) begin : g_queue
    /* verilator lint_off UNUSEDSIGNAL */
    logic [FIFO_COUNT_W-1:0] count;
    /* verilator lint_on UNUSEDSIGNAL */

    bnt_fifo #(
        .WIDTH(ITEM_W),
        .DEPTH(FU_FIFO_DEPTH)
    ) u_fifo (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_clear(1'b0),
        .i_push (r2_valid_r[p] && !fifo_full[p]),
        .i_data (push_item[p]),
        .o_full (fifo_full[p]),
        .i_pop  (fifo_pop[p]),
        .o_data (fifo_head[p]),
        .o_empty(fifo_empty[p]),
        .o_count(count)
    );
  end

  // ---------------------------------------------------------------------------
  // GENERATOR REQUEST
  // ---------------------------------------------------------------------------
  // Round robin, starting after the port served last
  always_comb begin
    pick     = rr_pick(~fifo_empty, last_r);
    pick_any = !(&fifo_empty);
    head = '0;
    for (int p = 0; p < NUM_EGRESS; p++) begin
      if (pick[p]) begin
        head = head | fifo_head[p];
      end
    end
  end

  assign out_load = !gen_valid_r || i_gen_ready;

  always_comb begin
    for (int p = 0; p < NUM_EGRESS; p++) begin
      fifo_pop[p] = out_load && pick[p];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gen_valid_r <= 1'b0;
      last_r      <= PORT_W'(NUM_EGRESS - 1);
    end else if (out_load) begin
      gen_valid_r <= pick_any;
      for (int p = 0; p < NUM_EGRESS; p++) begin
        if (pick[p]) begin
          last_r <= PORT_W'(p);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (out_load && pick_any) begin
      gen_req_r              <= '0;
      gen_req_r.kind         <= GEN_FOLLOW_UP;
      gen_req_r.egress       <= egress_mask_t'(1) << head.port;
      gen_req_r.domain       <= head.key.domain;
      gen_req_r.seq_id       <= head.key.seq_id;
      gen_req_r.src_port_id  <= head.key.src_port_id;
      gen_req_r.log_interval <= head.log_interval;
      gen_req_r.cf           <= head.cf;
      gen_req_r.ts           <= head.ts;
    end
  end

  assign o_gen_valid = gen_valid_r;
  assign o_gen_req   = gen_req_r;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_gen_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_gen_valid && !i_gen_ready) |=> (o_gen_valid && $stable(
      o_gen_req
  )));

  for (genvar p = 0; p < NUM_EGRESS; p++) begin : g_port_assert
    a_fifo_no_overflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) r2_valid_r[p] |-> !fifo_full[p]);
    a_one_report_waiting :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (i_report_valid[p] && i_report[p].two_step) |-> !r1_valid_r[p] || r1_go[p] || r1_drop[p]);
    a_read_ready :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        r1_go[p] |-> i_view.ready && i_view.origin_known && i_view.owned);
    a_grant_requested :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_view_grant[p] |-> o_view_req[p]);
    a_report_port :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_report_valid[p] |-> (i_report[p].port == port_e'(p)));
  end
`endif

endmodule
