// IFFT delay line on a one-port RAM

module swr_ifft_dline #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 32,
    parameter int unsigned RAM_WORDS = DEPTH / 2,
    localparam int unsigned WORDS = DEPTH / 2,
    localparam int unsigned ADDR_W = $clog2(WORDS),
    localparam int unsigned RAM_AW = $clog2(RAM_WORDS),
    localparam int unsigned HEAD_N = 4,
    localparam int unsigned HCOUNT_W = 3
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
  logic pair_low_valid;
  logic [2*WIDTH-1:0] write_word;
  logic write_valid;
  logic [ADDR_W-1:0] write_addr;
  logic [ADDR_W-1:0] read_addr;
  logic [ADDR_W:0] stored_words;
  logic read_pending;
  logic [WIDTH-1:0] head[HEAD_N];
  logic [HCOUNT_W-1:0] head_count;
  logic [HCOUNT_W-1:0] head_left;
  logic [HCOUNT_W:0] head_room;
  logic do_write;
  logic do_read;
  logic ram_en;
  logic [RAM_AW-1:0] ram_addr;
  logic [2*WIDTH-1:0] ram_rdata;

  // Choose the RAM access: a finished pair first, then a prefetch
  assign head_left = head_count - HCOUNT_W'(pop);
  assign head_room = {1'b0, head_left} + (read_pending ? (HCOUNT_W + 1)'(2) : '0) + (HCOUNT_W + 1)'(2);
  assign do_write = write_valid;
  assign do_read = !write_valid && (stored_words != '0) && (head_room <= (HCOUNT_W + 1)'(HEAD_N));
  assign ram_en = do_write || do_read;
  assign ram_addr = RAM_AW'(do_write ? write_addr : read_addr);

  swr_ram_sp #(
      .DEPTH(RAM_WORDS),
      .WIDTH(2 * WIDTH)
  ) u_ram (
      .clk  (clk),
      .en   (ram_en),
      .we   (do_write),
      .addr (ram_addr),
      .wdata(write_word),
      .rdata(ram_rdata)
  );

  // Pair up pushed entries into RAM words
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      pair_low_valid <= 1'b0;
      write_valid <= 1'b0;
      write_addr <= '0;
    end else begin
      if (push) begin
        pair_low_valid <= !pair_low_valid;
      end
      if (push && pair_low_valid) begin
        write_valid <= 1'b1;
      end else if (do_write) begin
        write_valid <= 1'b0;
      end
      if (do_write) begin
        write_addr <= (write_addr == ADDR_W'(WORDS - 1)) ? '0 : write_addr + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (push && !pair_low_valid) begin
      pair_low <= push_data;
    end
    if (push && pair_low_valid) begin
      write_word <= {push_data, pair_low};
    end
  end

  // Prefetch words into the head buffer
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      read_addr <= '0;
      stored_words <= '0;
      read_pending <= 1'b0;
      head_count <= '0;
    end else begin
      if (do_read) begin
        read_addr <= (read_addr == ADDR_W'(WORDS - 1)) ? '0 : read_addr + 1'b1;
      end
      stored_words <= stored_words + (ADDR_W + 1)'(do_write) - (ADDR_W + 1)'(do_read);
      read_pending <= do_read;
      head_count   <= head_left + (read_pending ? HCOUNT_W'(2) : '0);
    end
  end

  // Shift the head buffer on a pop and append a word that was read
  always_ff @(posedge clk) begin
    for (int slot = 0; slot < HEAD_N; slot++) begin
      if (read_pending && HCOUNT_W'(slot) == head_left) begin
        head[slot] <= ram_rdata[WIDTH-1:0];
      end else if (read_pending && HCOUNT_W'(slot) == head_left + 1'b1) begin
        head[slot] <= ram_rdata[2*WIDTH-1:WIDTH];
      end else if (pop && slot < HEAD_N - 1) begin
        head[slot] <= head[(slot+1)%HEAD_N];
      end
    end
  end

  assign head_valid = (head_count != '0);
  assign head_data = head[0];
  assign nonempty = pair_low_valid || write_valid || (stored_words != '0) || read_pending ||
      (head_count != '0);

endmodule
