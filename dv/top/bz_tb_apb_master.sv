// APB4 master for the testbench, one access at a time in request order.
// The request queue and state are updated in place at the clock edge.
/* verilator lint_off BLKSEQ */
/* verilator lint_off PROCASSINIT */

module bz_tb_apb_master
  import bz_pkg::*;
  import bz_tb_top_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  i_rst_n_nxt,  // reset value for the next cycle
    output logic                  o_psel,
    output logic                  o_penable,
    output logic                  o_pwrite,
    output logic [APB_ADDR_W-1:0] o_paddr,
    output logic [APB_DATA_W-1:0] o_pwdata,
    output logic [APB_STRB_W-1:0] o_pstrb,
    output logic [           2:0] o_pprot,
    input  logic [APB_DATA_W-1:0] i_prdata,
    input  logic                  i_pready,
    input  logic                  i_pslverr
);

  localparam int ACCESS_LIMIT = 16;  // cycles of access phase before a hang is reported

  typedef enum logic [1:0] {
    APB_IDLE,
    APB_SETUP,
    APB_ACCESS
  } apb_state_e;

  bz_tb_apb_port port = new();
  apb_state_e    state = APB_IDLE;
  int            wait_cycles;

  initial begin
    o_psel = 1'b0;
    o_penable = 1'b0;
    o_pwrite = 1'b0;
    o_paddr = '0;
    o_pwdata = '0;
    o_pstrb = '0;
    o_pprot = '0;
  end

  // A request queued during reset starts its setup phase in the first cycle
  // in which reset is low no longer.
  always @(posedge clk) begin
    // Reset in the middle of an access abandons it
    if (!rst_n && state != APB_IDLE) begin
      port.post('0, 1'b1, 1'b1);
      state = APB_IDLE;
    end

    case (state)
      APB_SETUP: begin
        o_penable <= 1'b1;
        state = APB_ACCESS;
        wait_cycles = 0;
      end
      APB_ACCESS: begin
        if (i_pready) begin
          port.post(i_prdata, i_pslverr, 1'b0);
          state = APB_IDLE;
        end else if (++wait_cycles > ACCESS_LIMIT) begin
          $display("FAIL at %0t: APB access to %h has no PREADY after %0d cycles", $time,
                   port.requests[0].addr, ACCESS_LIMIT);
          port.hangs++;
          port.post('0, 1'b1, 1'b1);
          state = APB_IDLE;
        end
      end
      default: ;
    endcase

    if (state == APB_IDLE) begin
      if (i_rst_n_nxt && port.requests.size() > 0) begin
        o_psel <= 1'b1;
        o_penable <= 1'b0;
        o_pwrite <= port.requests[0].write;
        o_paddr <= port.requests[0].addr;
        o_pwdata <= port.requests[0].wdata;
        o_pstrb <= port.requests[0].strb;
        o_pprot <= 3'($urandom);
        state = APB_SETUP;
      end else begin
        o_psel <= 1'b0;
        o_penable <= 1'b0;
      end
    end
  end

endmodule
