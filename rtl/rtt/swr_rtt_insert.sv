// Insertion of one value into its sorted burst slot

module swr_rtt_insert
  import swr_pkg::*;
#(
    parameter int unsigned RTT_W = 24,
    localparam int unsigned SLOT_IDX_W = $clog2(AVG_SLOTS),
    localparam int unsigned INDEX_W = $clog2(AVG_DEPTH)
) (
    input logic clk,
    input logic rst_n,

    // Value and the number of values the slot holds before it
    input logic                         start,
    input logic        [SLOT_IDX_W-1:0] start_slot,
    input logic        [   INDEX_W-1:0] start_count,
    input logic signed [     RTT_W-1:0] start_value,

    output logic                  busy,
    output logic [SLOT_IDX_W-1:0] slot,

    // Slot RAM port, used in every cycle while busy
    output logic                      ram_en,
    output logic                      ram_we,
    output logic        [INDEX_W-1:0] ram_index,
    output logic signed [  RTT_W-1:0] ram_wdata,
    input  logic signed [  RTT_W-1:0] ram_rdata
);

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_READ,
    ST_MOVE,
    ST_PLACE
  } state_e;

  state_e state;
  logic [INDEX_W-1:0] index;
  logic signed [RTT_W-1:0] value;
  logic larger;

  assign busy   = (state != ST_IDLE);
  assign larger = ram_rdata > value;

  // Read an entry, then write it one place up or put the value above it
  always_comb begin
    ram_en = busy;
    ram_we = (state != ST_READ);
    ram_index = index;
    ram_wdata = value;
    if (state == ST_MOVE) begin
      ram_index = index + 1'b1;
      if (larger) begin
        ram_wdata = ram_rdata;
      end
    end
  end

  // Walk down from the top entry
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= ST_IDLE;
    end else begin
      case (state)
        ST_IDLE: begin
          if (start) begin
            state <= (start_count == '0) ? ST_PLACE : ST_READ;
          end
        end
        ST_READ: begin
          state <= ST_MOVE;
        end
        ST_MOVE: begin
          if (!larger) begin
            state <= ST_IDLE;
          end else if (index == '0) begin
            state <= ST_PLACE;
          end else begin
            state <= ST_READ;
          end
        end
        default: begin
          state <= ST_IDLE;
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (state == ST_IDLE && start) begin
      slot  <= start_slot;
      value <= start_value;
      index <= (start_count == '0) ? '0 : start_count - 1'b1;
    end
    if (state == ST_MOVE && larger && index != '0) begin
      index <= index - 1'b1;
    end
  end

endmodule
