// Reset synchronizer, asynchronous assertion and synchronous release
module scv_rst_sync #(
    parameter int unsigned STAGES = 2
) (
    input  logic clk,
    input  logic rst_in_n,
    output logic rst_out_n
);

  logic [STAGES-1:0] chain;

  always_ff @(posedge clk or negedge rst_in_n) begin
    if (!rst_in_n) begin
      chain <= '0;
    end else begin
      chain <= {chain[STAGES-2:0], 1'b1};
    end
  end

  assign rst_out_n = chain[STAGES-1];

endmodule
