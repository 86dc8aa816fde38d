// RAM-backed FIFO on a one-port RAM

module swr_fifo_ram #(
    parameter  int unsigned WIDTH      = 32,
    parameter  int unsigned DEPTH      = 512,
    localparam int unsigned PAIRS      = DEPTH / 2,
    localparam int unsigned PAIR_PTR_W = $clog2(PAIRS),
    localparam int unsigned PAIR_CNT_W = $clog2(PAIRS + 1),
    localparam int unsigned LEVEL_W    = $clog2(DEPTH + 8)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               flush,
    input  logic               in_valid,
    output logic               in_ready,
    input  logic [  WIDTH-1:0] in_data,
    output logic               out_valid,
    input  logic               out_ready,
    output logic [  WIDTH-1:0] out_data,
    output logic [LEVEL_W-1:0] level
);

  // Entries go to the RAM in pairs, so one port keeps up with a push and a pop
  // per cycle. The RAM's read data holds the head pair between reads, so no
  // output buffer is needed; three write entries let a write wait a cycle for
  // a read.
  localparam int unsigned WBUF_DEPTH = 3;

  logic [WBUF_DEPTH-1:0][WIDTH-1:0] write_buf;
  logic [1:0] write_count;
  logic [1:0] head_count;
  logic [PAIR_PTR_W-1:0] ram_write_ptr;
  logic [PAIR_PTR_W-1:0] ram_read_ptr;
  logic [PAIR_CNT_W-1:0] ram_pairs;

  logic ram_empty;
  logic ram_full;
  logic bypass;
  logic must_write;
  logic do_read;
  logic do_write;
  logic push;
  logic pop;
  logic [1:0] taken;
  logic [2*WIDTH-1:0] ram_rdata;

  // Decide the port use; a read follows the pop of the head pair's last entry
  always_comb begin
    ram_empty = (ram_pairs == '0);
    ram_full = (ram_pairs == PAIR_CNT_W'(PAIRS));
    bypass = ram_empty && (head_count == '0);
    must_write = (write_count == 2'd3) && !ram_full;
    do_read    = !must_write && !ram_empty &&
        ((head_count == '0) || ((head_count == 2'd1) && out_ready));
    do_write = must_write || (!bypass && !do_read && (write_count >= 2'd2) && !ram_full);
    taken = do_write ? 2'd2 : 2'(bypass && pop);
  end

  assign in_ready = !((write_count == 2'd3) && ram_full);
  assign push = in_valid && in_ready;
  assign out_valid = bypass ? ((write_count != '0) && !must_write) : (head_count != '0);
  assign out_data = bypass ? write_buf[0] :
      (head_count == 2'd2) ? ram_rdata[WIDTH-1:0] : ram_rdata[2*WIDTH-1:WIDTH];
  assign pop = out_valid && out_ready;

  swr_ram_sp #(
      .DEPTH(PAIRS),
      .WIDTH(2 * WIDTH)
  ) u_ram (
      .clk  (clk),
      .en   (do_read || do_write),
      .we   (do_write),
      .addr (do_write ? ram_write_ptr : ram_read_ptr),
      .wdata({write_buf[1], write_buf[0]}),
      .rdata(ram_rdata)
  );

  // Control state
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      write_count   <= '0;
      head_count    <= '0;
      ram_write_ptr <= '0;
      ram_read_ptr  <= '0;
      ram_pairs     <= '0;
    end else begin
      write_count <= write_count - taken + 2'(push);
      if (do_read) begin
        head_count   <= 2'd2;
        ram_read_ptr <= ram_read_ptr + 1'b1;
      end else if (pop && !bypass) begin
        head_count <= head_count - 1'b1;
      end
      if (do_write) begin
        ram_write_ptr <= ram_write_ptr + 1'b1;
      end
      ram_pairs <= ram_pairs + PAIR_CNT_W'(do_write) - PAIR_CNT_W'(do_read);
    end
  end

  // Shift the write buffer and append the new entry
  always_ff @(posedge clk) begin
    for (int unsigned slot = 0; slot < WBUF_DEPTH; slot++) begin
      if (slot + int'(taken) < WBUF_DEPTH) begin
        write_buf[slot] <= write_buf[slot+int'(taken)];
      end
    end
    if (push) begin
      write_buf[write_count-taken] <= in_data;
    end
  end

  assign level = LEVEL_W'(write_count) + LEVEL_W'({ram_pairs, 1'b0}) + LEVEL_W'(head_count);

endmodule
