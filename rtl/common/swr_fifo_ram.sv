// RAM-backed FIFO on a one-port RAM

module swr_fifo_ram #(
    parameter  int unsigned WIDTH      = 32,
    parameter  int unsigned DEPTH      = 512,
    parameter  bit          HELD_HEAD  = 1'b0,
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
  // per cycle. Three write entries let a write wait a cycle for a read.
  localparam int unsigned WBUF_DEPTH = 3;

  logic [WBUF_DEPTH-1:0][WIDTH-1:0] write_buf;
  logic [1:0] write_count;
  logic [PAIR_PTR_W-1:0] ram_write_ptr;
  logic [PAIR_PTR_W-1:0] ram_read_ptr;
  logic [PAIR_CNT_W-1:0] ram_pairs;

  logic ram_empty;
  logic ram_full;
  logic do_read;
  logic do_write;
  logic push;
  logic pop;
  logic [1:0] taken;
  logic [2*WIDTH-1:0] ram_rdata;

  assign ram_empty = (ram_pairs == '0);
  assign ram_full = (ram_pairs == PAIR_CNT_W'(PAIRS));
  assign push = in_valid && in_ready;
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

  // Write side and RAM pointers
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      write_count   <= '0;
      ram_write_ptr <= '0;
      ram_read_ptr  <= '0;
      ram_pairs     <= '0;
    end else begin
      write_count <= write_count - taken + 2'(push);
      if (do_write) begin
        ram_write_ptr <= ram_write_ptr + 1'b1;
      end
      if (do_read) begin
        ram_read_ptr <= ram_read_ptr + 1'b1;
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

  if (HELD_HEAD) begin : g_held

    // The RAM's read data holds the head pair between reads, so there is no
    // output buffer. Note that a head shown from the write entries is
    // withdrawn for two cycles when it goes to the RAM with its pair.
    logic [1:0] head_count;
    logic bypass;
    logic must_write;

    // Decide the port use; a read follows the pop of the head pair's last entry
    always_comb begin
      bypass = ram_empty && (head_count == '0);
      must_write = (write_count == 2'd3) && !ram_full;
      do_read    = !must_write && !ram_empty &&
          ((head_count == '0) || ((head_count == 2'd1) && out_ready));
      do_write = must_write || (!bypass && !do_read && (write_count >= 2'd2) && !ram_full);
      taken = do_write ? 2'd2 : 2'(bypass && pop);
    end

    assign in_ready = !((write_count == 2'd3) && ram_full);
    assign out_valid = bypass ? ((write_count != '0) && !must_write) : (head_count != '0);
    assign out_data = bypass ? write_buf[0] :
        (head_count == 2'd2) ? ram_rdata[WIDTH-1:0] : ram_rdata[2*WIDTH-1:WIDTH];

    always_ff @(posedge clk) begin
      if (!rst_n || flush) begin
        head_count <= '0;
      end else if (do_read) begin
        head_count <= 2'd2;
      end else if (pop && !bypass) begin
        head_count <= head_count - 1'b1;
      end
    end

    assign level = LEVEL_W'(write_count) + LEVEL_W'({ram_pairs, 1'b0}) + LEVEL_W'(head_count);

  end else begin : g_buffered

    // A four-entry output buffer takes the pair one cycle after its read and
    // keeps a shown head valid until it is popped
    localparam int unsigned OBUF_DEPTH = 4;

    logic [OBUF_DEPTH-1:0][WIDTH-1:0] out_buf;
    logic [1:0] out_head;
    logic [2:0] out_count;
    logic read_pending;
    logic [2:0] out_free;
    logic bypass;
    logic [1:0] bypass_count;

    // Decide the port use from state only
    always_comb begin
      out_free = 3'(OBUF_DEPTH) - out_count - (read_pending ? 3'd2 : 3'd0);
      bypass = ram_empty && !read_pending && (write_count != '0) && (out_free != '0);
      bypass_count = '0;
      if (bypass) begin
        bypass_count = (write_count >= 2'd2 && out_free >= 3'd2) ? 2'd2 : 2'd1;
      end
      do_write = 1'b0;
      do_read  = 1'b0;
      if (!bypass) begin
        if (write_count == 2'd3 && !ram_full) begin
          do_write = 1'b1;
        end else if (!ram_empty && out_free >= 3'd2) begin
          do_read = 1'b1;
        end else if (write_count >= 2'd2 && !ram_full) begin
          do_write = 1'b1;
        end
      end
      taken = do_write ? 2'd2 : bypass_count;
    end

    assign in_ready = (write_count - taken) != 2'd3;
    assign out_valid = (out_count != '0);
    assign out_data = out_buf[out_head];

    always_ff @(posedge clk) begin
      if (!rst_n || flush) begin
        out_head     <= '0;
        out_count    <= '0;
        read_pending <= 1'b0;
      end else begin
        read_pending <= do_read;
        if (pop) begin
          out_head <= out_head + 1'b1;
        end
        out_count <= out_count + (read_pending ? 3'd2 : 3'(bypass_count)) - 3'(pop);
      end
    end

    // Fill the output buffer from the RAM or the bypass
    always_ff @(posedge clk) begin
      logic [1:0] tail;
      tail = out_head + out_count[1:0];
      if (read_pending) begin
        out_buf[tail]      <= ram_rdata[WIDTH-1:0];
        out_buf[tail+2'd1] <= ram_rdata[2*WIDTH-1:WIDTH];
      end else if (bypass) begin
        out_buf[tail] <= write_buf[0];
        if (bypass_count == 2'd2) begin
          out_buf[tail+2'd1] <= write_buf[1];
        end
      end
    end

    assign level = LEVEL_W'(write_count) + LEVEL_W'({ram_pairs, 1'b0}) + LEVEL_W'(out_count) +
        (read_pending ? LEVEL_W'(2) : '0);

  end

endmodule
