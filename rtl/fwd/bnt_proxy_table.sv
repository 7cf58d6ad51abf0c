// Proxy node table of interlink source addresses, in flops with parallel compare.
module bnt_proxy_table
  import bnt_pkg::*;
#(
    parameter int ENTRIES = 64,
    parameter int LOOKUPS = 4
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic [LOOKUPS-1:0][MAC_W-1:0] i_lookup_mac,
    output logic [LOOKUPS-1:0]            o_lookup_hit,
    input  logic                          i_learn_valid,
    input  logic [  MAC_W-1:0]            i_learn_mac,
    input  logic                          i_flush
);

  localparam int INDEX_W = $clog2(ENTRIES);

  logic [ENTRIES-1:0]            valid_r;
  logic [ENTRIES-1:0][MAC_W-1:0] mac_r;
  logic [INDEX_W-1:0]            next_r;  // fills in order, then replaces round-robin
  logic                          learn_r;
  logic [  MAC_W-1:0]            learn_mac_r;
  logic [ENTRIES-1:0]            learn_match;
  logic                          learn_write;

  // LOOKUP
  always_comb begin
    for (int k = 0; k < LOOKUPS; k++) begin
      o_lookup_hit[k] = 1'b0;
      for (int e = 0; e < ENTRIES; e++) begin
        o_lookup_hit[k] |= valid_r[e] && (mac_r[e] == i_lookup_mac[k]);
      end
    end
  end

  // LEARN
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      learn_r <= 1'b0;
    end else begin
      learn_r <= i_learn_valid && !i_flush;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_learn_valid) begin
      learn_mac_r <= i_learn_mac;
    end
  end

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      learn_match[e] = valid_r[e] && (mac_r[e] == learn_mac_r);
    end
  end

  assign learn_write = learn_r && !(|learn_match) && !i_flush;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      next_r  <= '0;
    end else if (i_flush) begin
      valid_r <= '0;
      next_r  <= '0;
    end else if (learn_write) begin
      valid_r[next_r] <= 1'b1;
      next_r          <= (next_r == INDEX_W'(ENTRIES - 1)) ? '0 : next_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (learn_write) begin
      mac_r[next_r] <= learn_mac_r;
    end
  end

`ifndef SYNTHESIS
  // TABLE INVARIANTS
  logic [ENTRIES-1:0] duplicate_entry;

  always_comb begin
    duplicate_entry = '0;
    for (int e = 0; e < ENTRIES; e++) begin
      for (int f = e + 1; f < ENTRIES; f++) begin
        duplicate_entry[e] |= valid_r[e] && valid_r[f] && (mac_r[e] == mac_r[f]);
      end
    end
  end

  a_unique_entries :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) duplicate_entry == '0);
  a_flush_empties :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_flush |=> (valid_r == '0));
`endif

endmodule
