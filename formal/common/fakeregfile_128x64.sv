// Formal view of the ASAP7 fakeregfile_128x64 macro, read data left free.
module fakeregfile_128x64 (
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 6:0] raddr_in,
    output logic [63:0] rdata_out,
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 6:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in
);

  // Every read returns a free word, which covers any start contents and any write history. A
  // property that depends on the stored values cannot be proved with this view.
  (* anyseq *) logic [63:0] free_word;

  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= free_word;
    end
  end

endmodule
