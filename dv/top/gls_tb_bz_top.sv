// Takes the bz_top netlist out of reset with every flop unknown and checks that its control outputs are known.
`include "bz_tb_axi.svh"
`include "bz_tb_apb.svh"

module gls_tb_bz_top
  import bz_pkg::*;
  import bz_csr_pkg::*;
#(
    parameter int ARRAY_ROWS = 4,
    parameter int ARRAY_COLS = 4,
    parameter int GLB_BANKS  = 4,
    parameter int PPU_LANES  = 8
);

  localparam int RESET_CYCLES = 8;
  localparam int IDLE_CYCLES = 500;
  localparam int APB_WAIT_LIMIT = 64;
  localparam logic [APB_DATA_W-1:0] ID_VALUE = 32'h425a_0100;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = !clk;

  // DUT PORTS
  `BZ_TB_AXI_SIGNALS(logic [AXI_RESP_W-1:0])
  logic                   psel = 1'b0;
  logic                   penable = 1'b0;
  logic                   pwrite = 1'b0;
  logic [ APB_ADDR_W-1:0] paddr = '0;
  logic [ APB_DATA_W-1:0] pwdata = '0;
  logic [ APB_STRB_W-1:0] pstrb = '1;
  logic [            2:0] pprot = '0;
  logic [ APB_DATA_W-1:0] prdata;
  logic                   pready;
  logic                   pslverr;
  logic                   irq;

  // The AXI slave is idle and ready, so no response ever arrives.
  assign awready = 1'b1;
  assign wready  = 1'b1;
  assign bid     = '0;
  assign bresp   = '0;
  assign bvalid  = 1'b0;
  assign arready = 1'b1;
  assign rid     = '0;
  assign rdata   = '0;
  assign rresp   = '0;
  assign rlast   = 1'b0;
  assign rvalid  = 1'b0;

  bz_top #(
      .ARRAY_ROWS(ARRAY_ROWS),
      .ARRAY_COLS(ARRAY_COLS),
      .GLB_BANKS (GLB_BANKS),
      .PPU_LANES (PPU_LANES)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      `BZ_TB_AXI_PORTS,
      `BZ_TB_APB_PORTS,
      .o_irq        (irq)
  );

  // KNOWN OUTPUTS
  logic control_unknown;
  logic read_done;

  assign control_unknown = $isunknown(
      {awvalid, wvalid, arvalid, rready, bready, pready, pslverr, irq}
  );
  assign read_done = psel && penable && pready && !pwrite;

  bz_gls_check #(
      .UNIT("bz_top")
  ) u_check (
      .clk              (clk),
      .rst_n            (rst_n),
      .i_control_unknown(control_unknown),
      .i_data_valid     (read_done),
      .i_data_unknown   (read_done && $isunknown(prdata))
  );

  // IDLE OUTPUTS
  // Without a doorbell the engine must not start a transfer or raise the
  // interrupt.
  int errors = 0;
  int idle_edges = 0;
  int reads = 0;

  always @(posedge clk) begin
    if (rst_n === 1'b1) begin
      idle_edges++;
      if (awvalid !== 1'b0 || wvalid !== 1'b0 || arvalid !== 1'b0 || irq !== 1'b0) begin
        errors++;
        $display("FAIL at %0t: awvalid %b, wvalid %b, arvalid %b, irq %b while idle", $time,
                 awvalid, wvalid, arvalid, irq);
      end
    end
  end

  // APB READS
  // Inputs change on the falling edge and the outputs are sampled half a
  // cycle later, when the zero-delay netlist has settled.
  task automatic apb_read(input logic [APB_ADDR_W-1:0] addr, input logic [APB_DATA_W-1:0] expected,
                          input string name);
    int waits;

    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = addr;
    @(negedge clk);
    penable = 1'b1;
    #0.5;
    waits = 0;
    while (pready !== 1'b1 && waits < APB_WAIT_LIMIT) begin
      @(negedge clk);
      #0.5;
      waits++;
    end
    if (pready !== 1'b1) begin
      errors++;
      $display("FAIL at %0t: no PREADY for the read of %s after %0d cycles", $time, name, waits);
    end else if (pslverr !== 1'b0 || prdata !== expected) begin
      errors++;
      $display("FAIL at %0t: %s read %h with PSLVERR %b, expected %h", $time, name, prdata,
               pslverr, expected);
    end else begin
      $display("read %s: %h", name, prdata);
    end
    reads++;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
  endtask

  // MAIN
  // Reset is released on a rising edge, and the setup phase of the first
  // read is driven on the falling edge after it.
  initial begin
    repeat (RESET_CYCLES) @(posedge clk);
    rst_n <= 1'b1;
    @(negedge clk);
    apb_read(REG_ID, ID_VALUE, "ID");
    apb_read(REG_CONFIG, {8'(PPU_LANES), 8'(GLB_BANKS), 8'(ARRAY_COLS), 8'(ARRAY_ROWS)}, "CONFIG");
    apb_read(REG_STATUS, '0, "STATUS");
    apb_read(REG_IRQ_STATUS, '0, "IRQ_STATUS");
    while (idle_edges < IDLE_CYCLES) @(negedge clk);
    $display("%0d edges after reset, %0d APB reads", idle_edges, reads);
    if (errors == 0) begin
      $display("PASS gls_tb_bz_top");
      $finish;
    end else begin
      $display("FAIL gls_tb_bz_top: %0d errors", errors);
      $fatal(1);
    end
  end

endmodule
