// Event counters in address slots, read through two registered stages.
module bnt_stats
  import bnt_pkg::*;
  import bnt_cfg_pkg::*;
  import bnt_regs_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  stat_ev_t                  i_ev,
    input  logic                      i_clear,  // one cycle after the commit of CLEAR_COUNTERS
    input  logic                      i_sample,  // read cycle: take the counter of i_slot
    input  logic [COUNTER_SLOT_W-1:0] i_slot,  // (address - 0x200) / 4
    output logic [              31:0] o_value  // one cycle after i_sample, 0 for an empty slot
);

  localparam int COUNT_W = 32;
  localparam int NUM_SLOTS = 2 ** COUNTER_SLOT_W;
  localparam int BANK_W = 4;
  localparam int BANK_SLOTS = 2 ** BANK_W;
  localparam int NUM_BANKS = NUM_SLOTS / BANK_SLOTS;
  localparam int BANK_INDEX_W = COUNTER_SLOT_W - BANK_W;

  typedef logic [COUNT_W-1:0] count_t;

  function automatic bit slot_used(int slot);
    bit used = slot < DIRECT_CNT;
    for (int p = 0; p < NUM_EGRESS; p++) begin
      used |= slot >= LRE_SLOT + LRE_SLOT_STRIDE * p && slot < LRE_SLOT + LRE_SLOT_STRIDE * p + LRE_CNT;
    end
    used |= slot >= NODE_SLOT && slot < NODE_SLOT + NODE_CNT;
    return used;
  endfunction

  // ---------------------------------------------------------------------------
  // EVENTS IN SLOT ORDER
  // ---------------------------------------------------------------------------
  logic [DIRECT_CNT-1:0] events_direct;
  logic [ NUM_SLOTS-1:0] events;
  logic [ NUM_SLOTS-1:0] events_r;

  assign events_direct = DIRECT_CNT'(i_ev);

  if (PORT_SLOT != 0 || GLOBAL_SLOT != PORT_SLOT + NUM_EGRESS * PORT_CNT ||
      PTP_SLOT != GLOBAL_SLOT + GLOBAL_CNT || DIRECT_CNT > LRE_SLOT) begin : g_layout_error
    $error("counter slots do not follow the order of stat_ev_t");
  end

  always_comb begin
    events                 = '0;
    events[DIRECT_CNT-1:0] = events_direct;
    for (int p = 0; p < NUM_EGRESS; p++) begin
      events[LRE_SLOT+LRE_SLOT_STRIDE*p+:LRE_CNT] = i_ev.lre[p];
    end
    events[NODE_SLOT+:NODE_CNT] = i_ev.node;
  end

  // ---------------------------------------------------------------------------
  // COUNTERS
  // ---------------------------------------------------------------------------
  // Events arrive late in the cycle from the units, so they are registered before
  // the increment. The clear comes one cycle after its write commits, and it loads
  // the registered events, which are those of the commit cycle. So an event in the
  // commit cycle counts after the clear, and one in the cycle before is dropped.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      events_r <= '0;
    end else begin
      events_r <= events;
    end
  end

  count_t count_r[NUM_SLOTS];

  for (genvar i = 0; i < NUM_SLOTS; i++) begin : g_counter
    if (slot_used(i)) begin : g_used
      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          count_r[i] <= '0;
        end else if (i_clear) begin
          count_r[i] <= count_t'(events_r[i]);
        end else begin
          count_r[i] <= count_r[i] + count_t'(events_r[i]);
        end
      end
    end else begin : g_empty
      assign count_r[i] = '0;
    end
  end

  // ---------------------------------------------------------------------------
  // READ
  // ---------------------------------------------------------------------------
  // Each bank of 16 slots selects in the read cycle, and the bank is picked in the
  // next, so neither stage is a full 128-way mux.
  count_t                    bank_value_r[NUM_BANKS];
  logic   [BANK_INDEX_W-1:0] bank_r;

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        bank_value_r[b] <= '0;
      end else if (i_sample) begin
        bank_value_r[b] <= count_r[b*BANK_SLOTS+int'(i_slot[BANK_W-1:0])];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bank_r <= '0;
    end else if (i_sample) begin
      bank_r <= i_slot[COUNTER_SLOT_W-1:BANK_W];
    end
  end

  assign o_value = bank_value_r[bank_r];

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  localparam int LAST_SLOT = NODE_SLOT + NODE_CNT - 1;

  count_t first_count;
  count_t last_count;
  count_t slot_count;
  assign first_count = count_r[0];
  assign last_count  = count_r[LAST_SLOT];
  assign slot_count  = count_r[i_slot];

  a_clear_takes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_clear ##1 !i_clear |=> first_count == count_t'($past(
      events_r[0], 2
  )) + count_t'($past(
      events_r[0]
  )));
  a_count_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_clear |=> last_count - $past(
      last_count
  ) == count_t'($past(
      events_r[LAST_SLOT]
  )));
  a_read_returns_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_sample |=> o_value == $past(
      slot_count
  ));
`endif

endmodule
