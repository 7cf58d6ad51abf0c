// Proxy node table of interlink source addresses, in flops with parallel compare.
module bnt_proxy_table
  import bnt_pkg::*;
#(
    parameter int ENTRIES = 64,
    parameter int LOOKUPS = 4
) (
    input  logic                                  i_clk,
    input  logic                                  i_rst_n,
    input  logic [        LOOKUPS-1:0][MAC_W-1:0] i_lookup_mac,
    output logic [        LOOKUPS-1:0]            o_lookup_hit,
    input  logic                                  i_learn_valid,
    input  logic [          MAC_W-1:0]            i_learn_mac,
    input  logic                                  i_flush,
    input  logic [$clog2(ENTRIES)-1:0]            i_read_index,
    output logic                                  o_read_valid,
    output logic [          MAC_W-1:0]            o_read_mac,
    output logic [  $clog2(ENTRIES):0]            o_count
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

  // READ PORT
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_read_valid <= 1'b0;
    end else begin
      o_read_valid <= valid_r[i_read_index];
    end
  end

  always_ff @(posedge i_clk) begin
    o_read_mac <= mac_r[i_read_index];
  end

  // VALID ENTRIES
  // Entries fill in index order and are only ever replaced once full, so a write
  // to an invalid entry is the only change of the count.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_count <= '0;
    end else if (i_flush) begin
      o_count <= '0;
    end else if (learn_write && !valid_r[next_r]) begin
      o_count <= o_count + 1'b1;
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
  a_count_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_count == ($clog2(
      ENTRIES
  ) + 1)'($countones(
      valid_r
  )));
`endif

endmodule
