// Supervision rounds: the own frame and one frame per proxied node.
module bnt_sup_tx
  import bnt_pkg::*;
  import bnt_ptp_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_sup_en,
    input  logic     [NODE_FORGET_W-1:0] i_life_check,
    input  mode_e                        i_mode,
    input  logic     [        MAC_W-1:0] i_own_mac,
    input  logic                         i_tick,
    output logic                         o_gen_valid,
    input  logic                         i_gen_ready,
    output gen_req_t                     o_gen_req,
    input  logic                         i_gen_open,     // last supervision frame in the generator
    input  logic     [     NUM_RING-1:0] i_egress_held,  // A, B hold a copy of one
    input  speed_e   [     NUM_RING-1:0] i_speed,
    output logic     [PROXY_INDEX_W-1:0] o_proxy_index,
    input  logic                         i_proxy_valid,
    input  logic     [        MAC_W-1:0] i_proxy_mac,
    output logic                         o_sup_sent
);

  localparam logic [15:0] SUP_PATH_VERSION = 16'h0001;
  localparam logic [7:0] TLV_HSR_NODE = 8'd23;
  localparam logic [7:0] TLV_PRP_NODE = 8'd20;  // duplicate discard
  localparam logic [7:0] TLV_REDBOX = 8'd30;
  localparam logic [7:0] TLV_MAC_LEN = 8'd6;
  localparam egress_mask_t SUP_EGRESS = 3'b011;
  // A held port is waited for 2^16, 2^19 or 2^22 cycles at 1000, 100 or 10 Mb/s, about
  // ten maximum frames, before the next frame leaves it out.
  localparam int WAIT_W = 23;

  typedef logic [NODE_FORGET_W:0] tick_count_t;
  typedef logic [PROXY_INDEX_W:0] scan_index_t;  // top bit: scan past the last entry

  // ---------------------------------------------------------------------------
  // ROUND SCHEDULE
  // ---------------------------------------------------------------------------
  // The tick count restarts at the tick a round falls due, also when that round has to
  // wait for the running one, so a late round does not shift the ones after it.
  logic                            enable;
  logic                            armed_r;  // first round of this enable period is due or done
  logic        [NODE_FORGET_W-1:0] ticks_r;  // ticks since the last round fell due
  tick_count_t                     ticks_inc;
  logic                            tick_due;
  logic                            due_r;
  logic                            running_r;
  logic                            start;
  logic                            round_end;

  assign enable    = i_sup_en && i_life_check != '0;
  assign ticks_inc = {1'b0, ticks_r} + tick_count_t'(1);
  assign tick_due  = enable && i_tick && (!armed_r || ticks_inc >= {1'b0, i_life_check});
  assign start     = enable && due_r && !running_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      armed_r <= 1'b0;
      ticks_r <= '0;
      due_r   <= 1'b0;
    end else if (!enable) begin
      armed_r <= 1'b0;
      ticks_r <= '0;
      due_r   <= 1'b0;
    end else begin
      if (tick_due) begin
        armed_r <= 1'b1;
        ticks_r <= '0;
      end else if (i_tick) begin
        ticks_r <= ticks_inc[NODE_FORGET_W-1:0];
      end
      due_r <= tick_due || (due_r && !start);
    end
  end

  // ---------------------------------------------------------------------------
  // ROUND CONTENTS
  // ---------------------------------------------------------------------------
  // Mode and own address are taken at the start, so a held request stays stable.
  logic             redbox_r;  // HSR-SAN or HSR-PRP: proxied nodes and TLV2
  logic             prp_r;  // DANP: TLV1 type 20
  logic [MAC_W-1:0] own_mac_r;

  always_ff @(posedge i_clk) begin
    if (start) begin
      redbox_r  <= i_mode inside {MODE_HSR_SAN, MODE_HSR_PRP};
      prp_r     <= i_mode == MODE_DANP;
      own_mac_r <= i_own_mac;
    end
  end

  // ---------------------------------------------------------------------------
  // PROXY SCAN
  // ---------------------------------------------------------------------------
  // One read per cycle. A read is not issued in the cycle its predecessor answers valid,
  // so the index register already points past the entry found and no answer is lost.
  logic                    scan_on_r;
  scan_index_t             scan_index_r;
  logic                    read_valid_r;  // answer for the index of the previous cycle due now
  logic                    hit;
  logic                    issue;
  logic                    next_full_r;  // entry found, waiting for the request register
  logic        [MAC_W-1:0] next_mac_r;
  logic                    scan_busy;
  logic                    take;
  logic                    req_valid_r;
  logic                    load_own;
  logic                    load_next;

  assign hit       = scan_on_r && read_valid_r && i_proxy_valid;
  assign issue     = scan_on_r && !scan_index_r[PROXY_INDEX_W] && !next_full_r && !hit;
  assign scan_busy = scan_on_r && (!scan_index_r[PROXY_INDEX_W] || read_valid_r || next_full_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scan_on_r    <= 1'b0;
      scan_index_r <= '0;
      read_valid_r <= 1'b0;
      next_full_r  <= 1'b0;
    end else begin
      if (start) begin
        scan_on_r    <= i_mode inside {MODE_HSR_SAN, MODE_HSR_PRP};
        scan_index_r <= '0;
      end else if (!enable || (scan_on_r && !scan_busy)) begin
        scan_on_r <= 1'b0;
      end else if (issue) begin
        scan_index_r <= scan_index_r + scan_index_t'(1);
      end
      read_valid_r <= issue && enable;
      if (!enable) begin
        next_full_r <= 1'b0;
      end else if (hit) begin
        next_full_r <= 1'b1;
      end else if (load_next) begin
        next_full_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (hit) begin
      next_mac_r <= i_proxy_mac;
    end
  end

  assign o_proxy_index = scan_index_r[PROXY_INDEX_W-1:0];

  // ---------------------------------------------------------------------------
  // PACING
  // ---------------------------------------------------------------------------
  // A frame after the first of a round waits until the previous one has left the
  // generator and no ring port holds a copy. The generator's hold rises in the cycle
  // after the take, so the request register stays empty for that cycle. A port held
  // past its wait is left out of the frames until it lets go, so that a congested or
  // stuck port does not stop the supervision of the other.
  logic                        pace_ready;
  logic                        pace_go;
  logic         [  WAIT_W-1:0] wait_r;
  logic         [NUM_RING-1:0] skipped_r;  // left out of a frame while still held
  logic         [NUM_RING-1:0] waited;
  logic         [NUM_RING-1:0] free;
  egress_mask_t                egress_nxt;
  egress_mask_t                egress_r;

  always_comb begin
    for (int p = 0; p < NUM_RING; p++) begin
      unique case (i_speed[p])
        SPEED_100: waited[p] = wait_r[19];
        SPEED_10:  waited[p] = wait_r[22];
        default:   waited[p] = wait_r[16];
      endcase
    end
    free       = ~i_egress_held;
    pace_ready = next_full_r && enable && !req_valid_r && !i_gen_open;
    if (free == '1) begin
      pace_go = 1'b1;
    end else if (free != '0) begin
      pace_go = (i_egress_held & ~(skipped_r | waited)) == '0;
    end else begin
      pace_go = &waited;
    end
    egress_nxt = (free == '0) ? SUP_EGRESS : egress_mask_t'(free);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wait_r    <= '0;
      skipped_r <= '0;
      egress_r  <= SUP_EGRESS;
    end else begin
      if (!pace_ready || load_next) begin
        wait_r <= '0;
      end else if (!wait_r[WAIT_W-1]) begin
        wait_r <= wait_r + WAIT_W'(1);
      end
      for (int p = 0; p < NUM_RING; p++) begin
        if (!i_egress_held[p]) begin
          skipped_r[p] <= 1'b0;
        end else if (load_next && (free != '0)) begin
          skipped_r[p] <= 1'b1;
        end
      end
      if (load_own) begin
        egress_r <= SUP_EGRESS;
      end else if (load_next) begin
        egress_r <= egress_nxt;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // REQUEST
  // ---------------------------------------------------------------------------
  logic [MAC_W-1:0] req_mac_r;  // MacAddressA
  logic [SEQ_W-1:0] seq_r;
  logic             sent_r;

  assign take      = req_valid_r && i_gen_ready;
  assign load_own  = start;
  assign load_next = pace_ready && pace_go;
  assign round_end = running_r && !req_valid_r && !scan_busy;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      running_r   <= 1'b0;
      req_valid_r <= 1'b0;
      seq_r       <= '0;
      sent_r      <= 1'b0;
    end else begin
      if (start) begin
        running_r <= 1'b1;
      end else if (round_end) begin
        running_r <= 1'b0;
      end
      if (load_own || load_next) begin
        req_valid_r <= 1'b1;
      end else if (take) begin
        req_valid_r <= 1'b0;
      end
      if (take) begin
        seq_r <= seq_r + SEQ_W'(1);
      end
      sent_r <= take;
    end
  end

  always_ff @(posedge i_clk) begin
    if (load_own) begin
      req_mac_r <= i_own_mac;
    end else if (load_next) begin
      req_mac_r <= next_mac_r;
    end
  end

  // Supervision body, wire order
  always_comb begin
    o_gen_req = '0;
    o_gen_req.kind = GEN_SUPERVISION;
    o_gen_req.egress = egress_r;
    o_gen_req.body = {
      SUP_PATH_VERSION,
      seq_r,
      prp_r ? TLV_PRP_NODE : TLV_HSR_NODE,
      TLV_MAC_LEN,
      req_mac_r,
      redbox_r ? TLV_REDBOX : 8'd0,
      redbox_r ? TLV_MAC_LEN : 8'd0,
      redbox_r ? own_mac_r : {MAC_W{1'b0}}
    };
  end

  assign o_gen_valid = req_valid_r;
  assign o_sup_sent  = sent_r;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_req_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_gen_valid && !i_gen_ready |=> o_gen_valid && $stable(
      o_gen_req
  ))
  else $error("supervision request changed or left before it was taken");

  a_req_in_round :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_gen_valid |-> running_r)
  else $error("supervision request outside a round");

  a_load_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (load_own || load_next) |-> !req_valid_r || take)
  else $error("supervision request loaded over a held one");

  a_one_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(load_own && load_next))
  else $error("own and proxy request loaded together");

  a_hit_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hit |-> !next_full_r)
  else $error("proxy entry found while the previous one still waits");

  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start |-> !scan_busy && !req_valid_r)
  else $error("supervision round started over a running one");

  a_seq_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take |=> seq_r == $past(
      seq_r
  ) + SEQ_W'(1))
  else $error("SupSequenceNumber did not step by one");

  a_egress_ring :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_gen_valid |-> o_gen_req.egress != '0 && (o_gen_req.egress & ~SUP_EGRESS) == '0)
  else $error("supervision request for no ring port or for the interlink");

  a_paced_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) load_next |-> !i_gen_open)
  else $error("supervision frame requested while the previous one is still in the generator");

  a_sent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_sup_sent == $past(take))
  else $error("SUP_SENT strobe does not follow the taken request");
`endif

endmodule
