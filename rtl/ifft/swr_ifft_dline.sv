// IFFT delay line on a one-port RAM

module swr_ifft_dline #(
    parameter  int unsigned DEPTH       = 256,
    parameter  int unsigned WIDTH       = 32,
    localparam int unsigned WORDS       = DEPTH / 2,
    localparam int unsigned ADDR_W      = $clog2(WORDS),
    localparam bit          SMALL_ARRAY = WORDS * 2 * WIDTH <= 4096
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             clear,
    input  logic             push,
    input  logic [WIDTH-1:0] push_data,
    input  logic             pop,
    output logic             head_valid,
    output logic [WIDTH-1:0] head_data,
    output logic             nonempty
);

  logic [WIDTH-1:0] pair_low;
  logic pair_valid;
  logic [ADDR_W-1:0] write_addr;
  logic [ADDR_W-1:0] read_addr;
  logic [ADDR_W:0] stored_words;
  logic do_write;
  logic do_read;
  logic [2*WIDTH-1:0] ram_rdata;

  // Head: a spare sample ahead of the word on the read port
  logic [WIDTH-1:0] spare;
  logic spare_valid;
  logic [1:0] word_left;
  logic [1:0] after_pop;

  // Write a pair as its second sample arrives; a read takes the other cycles.
  // Pairs complete at most every other cycle, and the spare lets a read wait
  // one cycle, so a steady pop never finds the head empty.
  assign do_write  = push && pair_valid;
  assign after_pop = 2'(spare_valid) + word_left - 2'(pop);
  assign do_read   = !do_write && (stored_words != '0) && (after_pop <= 2'd1);

  // The RAM wrapper builds an array of 4,096 bits or less from flops, so such
  // a line takes a register file macro instead
  if (SMALL_ARRAY) begin : g_file
    swr_ram_1r1w #(
        .DEPTH(WORDS),
        .WIDTH(2 * WIDTH),
        .MACRO(1'b1)
    ) u_ram (
        .clk  (clk),
        .re   (do_read),
        .raddr(read_addr),
        .rdata(ram_rdata),
        .we   (do_write),
        .waddr(write_addr),
        .wdata({push_data, pair_low})
    );
  end else begin : g_ram
    swr_ram_sp #(
        .DEPTH(WORDS),
        .WIDTH(2 * WIDTH)
    ) u_ram (
        .clk  (clk),
        .en   (do_write || do_read),
        .we   (do_write),
        .addr (do_write ? write_addr : read_addr),
        .wdata({push_data, pair_low}),
        .rdata(ram_rdata)
    );
  end

  always_ff @(posedge clk) begin
    if (push && !pair_valid) begin
      pair_low <= push_data;
    end
  end

  // Advance the pair, the addresses and the stored word count
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      pair_valid <= 1'b0;
      write_addr <= '0;
      read_addr <= '0;
      stored_words <= '0;
    end else begin
      if (push) begin
        pair_valid <= !pair_valid;
      end
      if (do_write) begin
        write_addr <= (write_addr == ADDR_W'(WORDS - 1)) ? '0 : write_addr + 1'b1;
      end
      if (do_read) begin
        read_addr <= (read_addr == ADDR_W'(WORDS - 1)) ? '0 : read_addr + 1'b1;
      end
      if (do_write) begin
        stored_words <= stored_words + 1'b1;
      end else if (do_read) begin
        stored_words <= stored_words - 1'b1;
      end
    end
  end

  // Take the head from the spare, else from the word, low half first. The
  // source is kept one-hot in its own flops, because the head feeds the
  // butterfly's carry chain.
  logic spare_valid_next;
  logic [1:0] word_left_next;
  logic from_spare;
  logic from_low;
  logic from_high;

  assign head_valid = spare_valid || (word_left != '0);
  assign head_data = ({WIDTH{from_spare}} & spare) | ({WIDTH{from_low}} & ram_rdata[WIDTH-1:0]) |
      ({WIDTH{from_high}} & ram_rdata[2*WIDTH-1:WIDTH]);

  // Consume the head on a pop; before a read, park what is left of the word
  always_comb begin
    spare_valid_next = spare_valid;
    word_left_next   = word_left;
    if (do_read) begin
      spare_valid_next = (after_pop == 2'd1);
      word_left_next   = 2'd2;
    end else if (pop && spare_valid) begin
      spare_valid_next = 1'b0;
    end else if (pop) begin
      word_left_next = word_left - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      spare_valid <= 1'b0;
      word_left <= '0;
      from_spare <= 1'b0;
      from_low <= 1'b0;
      from_high <= 1'b0;
    end else begin
      spare_valid <= spare_valid_next;
      word_left <= word_left_next;
      from_spare <= spare_valid_next;
      from_low <= !spare_valid_next && (word_left_next == 2'd2);
      from_high <= !spare_valid_next && (word_left_next != 2'd2);
    end
  end

  // A parked sample is always the high half, because the low half leaves first
  always_ff @(posedge clk) begin
    if (do_read && (pop || !spare_valid)) begin
      spare <= ram_rdata[2*WIDTH-1:WIDTH];
    end
  end

  assign nonempty = pair_valid || (stored_words != '0) || head_valid;

endmodule
