// TX calibration table access

module swr_timebase_cal
  import swr_cfg_pkg::*;
#(
    localparam int unsigned INDEX_W = $clog2(CAL_ENTRIES)
) (
    input logic clk,
    input logic rst_n,

    swr_cal_if.store port,

    // Row reads and writes on the frame table's register file
    output logic               read_req,
    output logic [INDEX_W-1:0] read_index,
    input  logic               read_grant,
    input  logic [  CAL_W-1:0] read_data,
    output logic               write_req,
    output logic [INDEX_W-1:0] write_index,
    output logic [  CAL_W-1:0] write_data,
    input  logic               write_grant,

    // Entries written since reset, the others read as zero
    output logic [CAL_ENTRIES-1:0] written
);

  typedef enum logic [1:0] {
    C_IDLE,
    C_READ,
    C_USE
  } cal_state_e;

  cal_state_e state;
  logic [CAL_W-1:0] old_value;

  // Every access reads the row first, so that a write keeps the lane it leaves alone. A write
  // that the port cannot take in the cycle after the read reads the row again, because another
  // read may have replaced it on the read port.
  assign old_value = written[port.index] ? read_data : '0;

  assign read_req = (state == C_READ);
  assign read_index = port.index;
  assign write_req = (state == C_USE) && port.write;
  assign write_index = port.index;
  assign write_data = {port.wstrb[1] ? port.wdata[15:8] : old_value[15:8],
                       port.wstrb[0] ? port.wdata[7:0] : old_value[7:0]};

  assign port.ack = (state == C_USE) && (!port.write || write_grant);
  assign port.rdata = (state == C_USE) ? old_value : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state   <= C_IDLE;
      written <= '0;
    end else begin
      unique case (state)
        C_IDLE: begin
          if (port.req) begin
            state <= C_READ;
          end
        end
        C_READ: begin
          if (read_grant) begin
            state <= C_USE;
          end
        end
        C_USE: begin
          if (port.ack) begin
            state <= C_IDLE;
          end else begin
            state <= C_READ;
          end
          if (write_req && write_grant) begin
            written[port.index] <= 1'b1;
          end
        end
        default: state <= C_IDLE;
      endcase
    end
  end

endmodule
