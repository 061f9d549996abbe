// Reset of the synthesized netlist from X, run in Icarus.
`timescale 1ns / 10ps

module tb_gls_reset;
  import rk_pkg::*;
  import rk_regs_pkg::*;

  localparam int RESET_CYCLES = 4;
  localparam int READY_LIMIT = 6000;
  localparam int DRAIN_CYCLES = 3000;
  localparam int WATCHDOG_CYCLES = 40000;
  localparam int DISTANCE = 3;
  localparam int ROUNDS = 13;  // reference round and four windows
  localparam int ROUND_GAP = 40;
  localparam int PATCH = 0;

  // CLOCK AND RESET

  logic clk = 0;
  logic rst_n = 0;
  int   cycle = 0;

  always #5 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // DUT

  logic                   syn_tvalid = 0;
  wire                    syn_tready;
  logic [SYN_DATA_W-1:0]  syn_tdata = '0;
  logic                   syn_tlast = 0;
  logic [SYN_USER_W-1:0]  syn_tuser = '0;
  wire                    frm_tvalid;
  logic                   frm_tready = 0;
  wire  [FRM_DATA_W-1:0]  frm_tdata;
  wire                    frm_tlast;
  logic                   axil_awvalid = 0;
  wire                    axil_awready;
  logic [AXIL_ADDR_W-1:0] axil_awaddr = '0;
  logic                   axil_wvalid = 0;
  wire                    axil_wready;
  logic [AXIL_DATA_W-1:0] axil_wdata = '0;
  logic [            3:0] axil_wstrb = '0;
  wire                    axil_bvalid;
  logic                   axil_bready = 0;
  wire  [            1:0] axil_bresp;
  logic                   axil_arvalid = 0;
  wire                    axil_arready;
  logic [AXIL_ADDR_W-1:0] axil_araddr = '0;
  wire                    axil_rvalid;
  logic                   axil_rready = 0;
  wire  [AXIL_DATA_W-1:0] axil_rdata;
  wire  [            1:0] axil_rresp;
  wire                    irq;

  rk_scd_top dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_syn_tvalid  (syn_tvalid),
      .o_syn_tready  (syn_tready),
      .i_syn_tdata   (syn_tdata),
      .i_syn_tlast   (syn_tlast),
      .i_syn_tuser   (syn_tuser),
      .o_frm_tvalid  (frm_tvalid),
      .i_frm_tready  (frm_tready),
      .o_frm_tdata   (frm_tdata),
      .o_frm_tlast   (frm_tlast),
      .i_axil_awvalid(axil_awvalid),
      .o_axil_awready(axil_awready),
      .i_axil_awaddr (axil_awaddr),
      .i_axil_awprot (3'b000),
      .i_axil_wvalid (axil_wvalid),
      .o_axil_wready (axil_wready),
      .i_axil_wdata  (axil_wdata),
      .i_axil_wstrb  (axil_wstrb),
      .o_axil_bvalid (axil_bvalid),
      .i_axil_bready (axil_bready),
      .o_axil_bresp  (axil_bresp),
      .i_axil_arvalid(axil_arvalid),
      .o_axil_arready(axil_arready),
      .i_axil_araddr (axil_araddr),
      .i_axil_arprot (3'b000),
      .o_axil_rvalid (axil_rvalid),
      .i_axil_rready (axil_rready),
      .o_axil_rdata  (axil_rdata),
      .o_axil_rresp  (axil_rresp),
      .o_irq         (irq)
  );

  // CONTROL OUTPUT CHECK

  // Inputs change just after the falling edge, so outputs are sampled one unit before the rising
  // edge, where the zero-delay netlist has settled.
  int   errors = 0;
  int   checked_cycles = 0;
  logic checking = 0;

  task automatic sample_point();
    #4;
  endtask

  task automatic fail(input string message);
    errors++;
    if (errors <= 20) $display("[%0d] ERROR %s", cycle, message);
  endtask

  localparam int NUM_CONTROLS = 12;
  string control_names[NUM_CONTROLS] = '{
      "o_syn_tready",
      "o_frm_tvalid",
      "o_frm_tlast",
      "o_axil_awready",
      "o_axil_wready",
      "o_axil_bvalid",
      "o_axil_bresp",
      "o_axil_arready",
      "o_axil_rvalid",
      "o_axil_rresp",
      "o_irq",
      "o_frm_tdata while valid"
  };

  int x_cycles[NUM_CONTROLS];
  int last_x_cycle[NUM_CONTROLS];

  initial begin : control_check
    logic [NUM_CONTROLS-1:0] unknown;
    forever begin
      @(negedge clk);
      sample_point();
      if (checking) begin
        checked_cycles++;
        unknown = {
          frm_tvalid === 1'b1 && $isunknown(frm_tdata),
          $isunknown(irq),
          $isunknown(axil_rresp),
          $isunknown(axil_rvalid),
          $isunknown(axil_arready),
          $isunknown(axil_bresp),
          $isunknown(axil_bvalid),
          $isunknown(axil_wready),
          $isunknown(axil_awready),
          $isunknown(frm_tlast),
          $isunknown(frm_tvalid),
          $isunknown(syn_tready)
        };
        for (int k = 0; k < NUM_CONTROLS; k++) begin
          if (unknown[k]) begin
            if (x_cycles[k] == 0) fail({control_names[k], " is X or Z"});
            x_cycles[k]++;
            last_x_cycle[k] = cycle;
          end
        end
      end
    end
  end

  initial begin : watchdog
    wait (cycle > WATCHDOG_CYCLES);
    fail($sformatf("watchdog at %0d cycles", cycle));
    finish_run();
  end

  // FRAME CONSUMER

  int frame_words = 0;
  int frame_packets = 0;
  int last_frame_cycle = 0;

  initial begin : frame_consumer
    forever begin
      @(negedge clk);
      frm_tready = rst_n;
      sample_point();
      if (rst_n && frm_tvalid === 1'b1) begin
        frame_words++;
        last_frame_cycle = cycle;
        if (frm_tlast === 1'b1) frame_packets++;
      end
    end
  end

  // HOST BFM

  // Icarus has no ref ports, so the ready is picked by number.
  typedef enum int {
    WAIT_SYN_TREADY,
    WAIT_AWREADY,
    WAIT_WREADY,
    WAIT_BVALID,
    WAIT_ARREADY,
    WAIT_RVALID
  } handshake_e;

  function automatic logic ready_of(input handshake_e which);
    case (which)
      WAIT_SYN_TREADY: return syn_tready;
      WAIT_AWREADY: return axil_awready;
      WAIT_WREADY: return axil_wready;
      WAIT_BVALID: return axil_bvalid;
      WAIT_ARREADY: return axil_arready;
      default: return axil_rvalid;
    endcase
  endfunction

  task automatic wait_handshake(input handshake_e which);
    int waited = 0;
    forever begin
      sample_point();
      if (ready_of(which) === 1'b1) return;
      if (++waited > 1000) begin
        fail($sformatf("%s never came", which.name()));
        return;
      end
      @(negedge clk);
    end
  endtask

  task automatic axil_write(input logic [AXIL_ADDR_W-1:0] addr, input logic [AXIL_DATA_W-1:0] data);
    @(negedge clk);
    axil_awvalid = 1;
    axil_awaddr  = addr;
    wait_handshake(WAIT_AWREADY);
    @(negedge clk);
    axil_awvalid = 0;
    axil_wvalid  = 1;
    axil_wdata   = data;
    axil_wstrb   = 4'hF;
    wait_handshake(WAIT_WREADY);
    @(negedge clk);
    axil_wvalid = 0;
    axil_bready = 1;
    wait_handshake(WAIT_BVALID);
    if (axil_bresp !== 2'b00) fail($sformatf("write %03h: response %b", addr, axil_bresp));
    @(negedge clk);
    axil_bready = 0;
  endtask

  task automatic axil_read(input logic [AXIL_ADDR_W-1:0] addr, output logic [AXIL_DATA_W-1:0] data);
    @(negedge clk);
    axil_arvalid = 1;
    axil_araddr  = addr;
    wait_handshake(WAIT_ARREADY);
    @(negedge clk);
    axil_arvalid = 0;
    axil_rready  = 1;
    wait_handshake(WAIT_RVALID);
    data = axil_rdata;
    if (axil_rresp !== 2'b00) fail($sformatf("read %03h: response %b", addr, axil_rresp));
    @(negedge clk);
    axil_rready = 0;
  endtask

  // SYNDROME SOURCE

  task automatic send_round(input logic [15:0] round, input logic final_round,
                            input logic [127:0] x_outcomes, input logic [127:0] z_outcomes);
    for (int beat = 0; beat < 8; beat++) begin
      @(negedge clk);
      syn_tvalid = 1;
      syn_tlast  = beat == 7;
      syn_tuser  = {final_round, round, 2'(PATCH)};
      case (beat)
        0: syn_tdata = x_outcomes[63:0];
        1: syn_tdata = x_outcomes[127:64];
        2: syn_tdata = z_outcomes[63:0];
        3: syn_tdata = z_outcomes[127:64];
        default: syn_tdata = '0;
      endcase
      wait_handshake(WAIT_SYN_TREADY);
    end
    @(negedge clk);
    syn_tvalid = 0;
    syn_tlast  = 0;
  endtask

  // RUN

  task automatic finish_run();
    for (int k = 0; k < NUM_CONTROLS; k++) begin
      if (x_cycles[k] != 0)
        $display("FIGURE %s unknown in %0d cycles, the last at cycle %0d", control_names[k],
                 x_cycles[k], last_x_cycle[k]);
    end
    $display("FIGURE %0d cycles checked after reset, %0d frame words in %0d packets", checked_cycles,
             frame_words, frame_packets);
    if (errors == 0 && checked_cycles > 0) $display("TEST PASSED gls_reset");
    else $display("TEST FAILED gls_reset: %0d errors", errors);
    $finish;
  endtask

  initial begin : main
    logic [AXIL_DATA_W-1:0] value;
    logic [AXIL_DATA_W-1:0] config_word;
    logic [127:0] x_outcomes;
    logic [127:0] z_outcomes;
    int ready_cycle;

    // Reset, released on a falling edge
    repeat (RESET_CYCLES) @(posedge clk);
    @(negedge clk);
    rst_n = 1;
    checking = 1;
    $display("reset released at cycle %0d after %0d cycles", cycle, RESET_CYCLES);

    // Scrub
    value = '0;
    while (value[STATUS_READY_BIT] !== 1'b1 && cycle < READY_LIMIT) begin
      axil_read(REG_STATUS, value);
      if ($isunknown(value)) fail($sformatf("STATUS reads %h", value));
    end
    if (value[STATUS_READY_BIT] !== 1'b1) fail("STATUS.ready never rose");
    ready_cycle = cycle;
    $display("STATUS.ready at cycle %0d", ready_cycle);

    // Patch 0 at d = 3 with the predecoder, every interrupt enabled
    axil_write(REG_IRQ_ENABLE, '1);
    config_word = '0;
    config_word[CFG_ENABLE_BIT] = 1;
    config_word[CFG_PREDECODER_BIT] = 1;
    config_word[CFG_DISTANCE_LSB+:4] = 4'(DISTANCE);
    axil_write(REG_PATCH_CFG + 12'(4 * PATCH), config_word);

    // Data error on plaquette (1, 1) from round 5 on, measurement error on (1, 0) in round 8
    for (int round = 0; round < ROUNDS; round++) begin
      x_outcomes = '0;
      z_outcomes = '0;
      if (round >= 5) x_outcomes[1*8+0] = 1;
      if (round == 8) z_outcomes[1*8+0] = 1;
      send_round(16'(round), round == ROUNDS - 1, x_outcomes, z_outcomes);
      repeat (ROUND_GAP) @(negedge clk);
    end

    // Drain the update packets
    last_frame_cycle = cycle;
    while (cycle - last_frame_cycle < DRAIN_CYCLES) @(negedge clk);
    if (frame_packets == 0) fail("no frame update left the block");
    axil_read(REG_CNT_COMMITTED_WINDOWS, value);
    $display("FIGURE committed windows %0d", value);
    if ($isunknown(value) || value == 0) fail($sformatf("committed windows read %h", value));
    axil_read(REG_IRQ_STATUS, value);
    $display("FIGURE IRQ_STATUS %h, o_irq %b", value, irq);
    finish_run();
  end

endmodule
