// Message packet sender

`include "ceu_defs.vh"

module ceu_msg_send #(
    parameter DATA_BEATS = 4
) (
    input  wire                                  clk,
    input  wire                                  rst_n,
    input  wire                                  load_valid,
    input  wire                                  load_start,
    input  wire [           `CEU_MSG_DATA_W-1:0] load_header,
    input  wire [DATA_BEATS*`CEU_MSG_DATA_W-1:0] load_data,
    input  wire                                  start,
    input  wire                                  drop,
    output wire                                  empty,
    output wire                                  holding,
    output wire                                  m_tvalid,
    input  wire                                  m_tready,
    output wire [           `CEU_MSG_DATA_W-1:0] m_tdata,
    output wire                                  m_tlast
);

  localparam BEAT_W = `CEU_MSG_DATA_W;
  localparam COUNT_W = 4;
  localparam [1:0] S_EMPTY = 2'd0;
  localparam [1:0] S_HOLD = 2'd1;
  localparam [1:0] S_SEND = 2'd2;
  localparam [COUNT_W-1:0] LAST_BEAT = DATA_BEATS;

  reg  [                  1:0] state_reg;
  reg  [          COUNT_W-1:0] beat_reg;
  reg  [           BEAT_W-1:0] header_reg;
  reg  [DATA_BEATS*BEAT_W-1:0] data_reg;

  wire                         beat_taken = (state_reg == S_SEND) && m_tready;
  wire                         last_taken = beat_taken && (beat_reg == LAST_BEAT);

  // Advance the packet
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= S_EMPTY;
      beat_reg  <= {COUNT_W{1'b0}};
    end else begin
      case (state_reg)
        S_EMPTY: begin
          if (load_valid) begin
            state_reg <= load_start ? S_SEND : S_HOLD;
            beat_reg  <= {COUNT_W{1'b0}};
          end
        end
        S_HOLD: begin
          if (drop) begin
            state_reg <= S_EMPTY;
          end else if (start) begin
            state_reg <= S_SEND;
          end
        end
        S_SEND: begin
          if (last_taken) begin
            state_reg <= S_EMPTY;
          end else if (beat_taken) begin
            beat_reg <= beat_reg + {{COUNT_W - 1{1'b0}}, 1'b1};
          end
        end
        default: state_reg <= S_EMPTY;
      endcase
    end
  end

  // Capture the packet
  always @(posedge clk) begin
    if (load_valid && state_reg == S_EMPTY) begin
      header_reg <= load_header;
      data_reg   <= load_data;
    end
  end

  // Select the beat
  reg [BEAT_W-1:0] beat_data;
  integer beat;

  always @* begin
    beat_data = header_reg;
    for (beat = 1; beat <= DATA_BEATS; beat = beat + 1) begin
      if (beat_reg == beat[COUNT_W-1:0]) begin
        beat_data = data_reg[(beat-1)*BEAT_W+:BEAT_W];
      end
    end
  end

  assign empty    = (state_reg == S_EMPTY);
  assign holding  = (state_reg == S_HOLD);
  // Hold the stream idle while the unit is in reset
  assign m_tvalid = rst_n && (state_reg == S_SEND);
  assign m_tdata  = beat_data;
  assign m_tlast  = (state_reg == S_SEND) && (beat_reg == LAST_BEAT);

endmodule
