// One way of the duplicate table: its own hash of the key and its entry RAM.
module bnt_hash_way
  import bnt_pkg::*;
  import bnt_dup_pkg::*;
#(
    parameter int WAY   = 0,
    parameter int SET_W = DUP_SET_W
) (
    input  logic                   i_clk,
    input  logic       [MAC_W-1:0] i_mac,
    input  logic       [SEQ_W-1:0] i_seq,
    output logic       [SET_W-1:0] o_set,    // hash of {i_mac, i_seq}, combinational
    input  logic                   i_en,
    input  logic                   i_we,
    input  logic       [SET_W-1:0] i_addr,
    input  dup_entry_t             i_wdata,
    output dup_entry_t             o_rdata
);

  // ---------------------------------------------------------------------------
  // HASH
  // ---------------------------------------------------------------------------
  // A CRC-10 of the 64-bit key {mac, seq}, MSB first, with its own polynomial
  // and start value per way. The low SET_W bits select the set.
  localparam logic [DUP_HASH_W-1:0] POLY[4] = '{10'h233, 10'h3D9, 10'h175, 10'h2B3};
  localparam logic [DUP_HASH_W-1:0] START[4] = '{10'h000, 10'h155, 10'h2AA, 10'h3FF};

  localparam int HASH_BIT_W = $clog2(DUP_HASH_W);

  function automatic logic [DUP_HASH_W-1:0] crc(logic [DUP_KEY_W-1:0] key,
                                                logic [DUP_HASH_W-1:0] start);
    logic [DUP_HASH_W-1:0] value;
    logic                  feedback;
    value = start;
    for (int i = DUP_KEY_W - 1; i >= 0; i--) begin
      feedback = value[DUP_HASH_W-1] ^ key[i];
      value    = {value[DUP_HASH_W-2:0], 1'b0} ^ (feedback ? POLY[WAY%4] : '0);
    end
    return value;
  endfunction

  // Key bits that feed hash bit j, found by hashing each unit vector
  function automatic logic [DUP_KEY_W-1:0] column(logic [HASH_BIT_W-1:0] j);
    logic [ DUP_KEY_W-1:0] mask;
    logic [DUP_HASH_W-1:0] hash;
    for (int k = 0; k < DUP_KEY_W; k++) begin
      hash    = crc(DUP_KEY_W'(1) << k, '0);
      mask[k] = hash[j];
    end
    return mask;
  endfunction

  localparam logic [DUP_HASH_W-1:0] START_TERM = crc('0, START[WAY%4]);

  logic [DUP_KEY_W-1:0] key;

  assign key = {i_mac, i_seq};

  // One balanced XOR tree per set bit
  for (genvar j = 0; j < SET_W; j++) begin : g_set_bit
    localparam logic [DUP_KEY_W-1:0] COLUMN = column(HASH_BIT_W'(j));
    assign o_set[j] = START_TERM[j] ^ (^(key & COLUMN));
  end

  // ---------------------------------------------------------------------------
  // ENTRY RAM
  // ---------------------------------------------------------------------------
  logic [DUP_ENTRY_W-1:0] rdata;

  bnt_ram_sp #(
      .DEPTH(2 ** SET_W),
      .WIDTH(DUP_ENTRY_W)
  ) u_ram (
      .i_clk  (i_clk),
      .i_en   (i_en),
      .i_we   (i_we),
      .i_addr (i_addr),
      .i_wdata(i_wdata),
      .o_rdata(rdata)
  );

  assign o_rdata = rdata;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  initial begin
    assert (SET_W <= DUP_HASH_W)
    else $error("SET_W exceeds the hash width");
  end
  a_write_known :
  assert property (@(posedge i_clk) (i_en && i_we) |-> !$isunknown(i_wdata.valid));
`endif

endmodule
