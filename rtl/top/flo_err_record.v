module flo_err_record #(
    parameter PORT_W  = 6,
    parameter CLASS_W = 2
) (
    input  wire [        8:1] hit,
    input  wire [ PORT_W-1:0] port,
    input  wire [CLASS_W-1:0] class_id,
    output wire               vld,
    output reg  [        3:0] cause,
    output wire [        5:0] record_port,
    output wire [        1:0] record_class
);

  localparam RECORD_PORT_W = 6;
  localparam RECORD_CLASS_W = 2;

  // framing outranks a header error in the same cell, a double error a single
  always @(*) begin
    if (hit[2]) begin
      cause = 4'd2;
    end else if (hit[1]) begin
      cause = 4'd1;
    end else if (hit[3]) begin
      cause = 4'd3;
    end else if (hit[5]) begin
      cause = 4'd5;
    end else if (hit[4]) begin
      cause = 4'd4;
    end else if (hit[6]) begin
      cause = 4'd6;
    end else if (hit[7]) begin
      cause = 4'd7;
    end else begin
      cause = 4'd8;
    end
  end

  assign vld = |hit;
  assign record_port = {{(RECORD_PORT_W - PORT_W) {1'b0}}, port};
  assign record_class = {{(RECORD_CLASS_W - CLASS_W) {1'b0}}, class_id};

endmodule
