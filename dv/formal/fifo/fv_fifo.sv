// Formal harness: the FIFO returns every accepted word once, in order.
module fv_fifo #(
    parameter bit HEAD_REG = 1'b0,
    parameter int WIDTH = 2
) (
    input logic             i_clk,
    input logic             i_clear,
    input logic             i_push,
    input logic [WIDTH-1:0] i_data,
    input logic             i_pop,
    input logic             i_watch   // the word pushed now is the one followed
);

  localparam int DEPTH = 4;
  localparam int COUNT_W = $clog2(DEPTH + 1);

  // ---------------------------------------------------------------------------
  // RESET AND FIFO
  // ---------------------------------------------------------------------------
  logic               init_r = 1'b1;
  logic               rst_n;
  logic               full;
  logic               empty;
  logic [  WIDTH-1:0] head;
  logic [COUNT_W-1:0] count;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  assign rst_n = !init_r;

  bnt_fifo #(
      .WIDTH   (WIDTH),
      .DEPTH   (DEPTH),
      .HEAD_REG(HEAD_REG)
  ) u_fifo (
      .i_clk  (i_clk),
      .i_rst_n(rst_n),
      .i_clear(i_clear),
      .i_push (i_push),
      .i_data (i_data),
      .o_full (full),
      .i_pop  (i_pop),
      .o_data (head),
      .o_empty(empty),
      .o_count(count)
  );

  // ---------------------------------------------------------------------------
  // USER CONTRACT
  // ---------------------------------------------------------------------------
  // No push into a full FIFO without a pop and no pop from an empty one, as the
  // FIFO's own assertions require of every user.
  always_comb begin
    if (rst_n && !i_clear) begin
      assume (!(i_push && full && !i_pop));
      assume (!(i_pop && empty));
    end
  end

  // ---------------------------------------------------------------------------
  // REFERENCE
  // ---------------------------------------------------------------------------
  // One word is followed from its push. Its place counts the words ahead of it,
  // so every pop moves it one step towards the head.
  logic [COUNT_W-1:0] model_count_r;
  logic               watched_r;
  logic [COUNT_W-1:0] place_r;
  logic [  WIDTH-1:0] word_r;
  logic               take;
  logic               leave;

  assign take  = i_watch && i_push && !watched_r;
  assign leave = watched_r && i_pop && (place_r == '0);

  always_ff @(posedge i_clk) begin
    if (!rst_n || i_clear) begin
      model_count_r <= '0;
      watched_r     <= 1'b0;
      place_r       <= '0;
    end else begin
      model_count_r <= model_count_r + COUNT_W'(i_push) - COUNT_W'(i_pop);
      if (take) begin
        watched_r <= 1'b1;
        place_r   <= model_count_r - COUNT_W'(i_pop);
      end else if (leave) begin
        watched_r <= 1'b0;
      end else if (watched_r && i_pop) begin
        place_r <= place_r - 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      word_r <= i_data;
    end
  end

  // ---------------------------------------------------------------------------
  // PROPERTIES
  // ---------------------------------------------------------------------------
  always_comb begin
    if (rst_n) begin
      assert (count == model_count_r);
      assert (empty == (model_count_r == '0));
      assert (full == (model_count_r == COUNT_W'(DEPTH)));
      if (watched_r && (place_r == '0)) begin
        assert (head == word_r);
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      cover (leave && full);
    end
  end

endmodule
