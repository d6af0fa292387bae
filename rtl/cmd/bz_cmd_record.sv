// Completion record port: one record in flight, held until its write response.
module bz_cmd_record
  import bz_pkg::*;
  import bz_desc_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        i_start,
    input  logic       [AXI_ADDR_W-1:0] i_addr,
    input  bz_record_t                  i_record,
    input  logic                        i_irq,
    output logic                        o_rec_valid,
    input  logic                        i_rec_ready,
    output logic       [AXI_ADDR_W-1:0] o_rec_addr,
    output bz_record_t                  o_rec_data,
    input  logic                        i_rec_done,
    input  logic                        i_rec_error,  // SLVERR or DECERR
    output logic                        o_idle,
    output logic                        o_good,       // write acknowledged without error
    output logic                        o_bad,        // write answered with an error
    output logic                        o_ok,         // the record in flight has status OK
    output logic                        o_irq
);

  typedef enum logic [1:0] {
    REC_IDLE,
    REC_SEND,
    REC_WAIT
  } rec_state_e;

  rec_state_e                  state_r;
  logic                        valid_r;
  logic       [AXI_ADDR_W-1:0] addr_r;
  bz_record_t                  data_r;
  logic                        irq_r;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_r <= REC_IDLE;
      valid_r <= 1'b0;
      addr_r  <= '0;
      data_r  <= '0;
      irq_r   <= 1'b0;
    end else begin
      unique case (state_r)
        REC_IDLE: begin
          if (i_start) begin
            state_r <= REC_SEND;
            valid_r <= 1'b1;
            addr_r  <= i_addr;
            data_r  <= i_record;
            irq_r   <= i_irq;
          end
        end
        REC_SEND: begin
          if (i_rec_ready) begin
            state_r <= REC_WAIT;
            valid_r <= 1'b0;
          end
        end
        REC_WAIT: begin
          if (i_rec_done) begin
            state_r <= REC_IDLE;
          end
        end
        default: state_r <= REC_IDLE;
      endcase
    end
  end

  assign o_rec_valid = valid_r;
  assign o_rec_addr = addr_r;
  assign o_rec_data = data_r;
  assign o_idle = state_r == REC_IDLE;
  assign o_good = (state_r == REC_WAIT) && i_rec_done && !i_rec_error;
  assign o_bad = (state_r == REC_WAIT) && i_rec_done && i_rec_error;
  assign o_ok = data_r.status == ST_OK;
  assign o_irq = irq_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_start_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) i_start |-> state_r == REC_IDLE);

  a_rec_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      o_rec_valid && !i_rec_ready |=> o_rec_valid && $stable(
      o_rec_data
  ) && $stable(
      o_rec_addr
  ));

  a_rec_done_expected :
  assert property (@(posedge clk) disable iff (!rst_n) i_rec_done |-> state_r == REC_WAIT);

  a_valid_in_send :
  assert property (@(posedge clk) disable iff (!rst_n) o_rec_valid == (state_r == REC_SEND));
`endif

endmodule
