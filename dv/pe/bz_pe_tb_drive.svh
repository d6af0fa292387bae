`ifndef BZ_PE_TB_DRIVE_SVH
`define BZ_PE_TB_DRIVE_SVH

// Offers the configuration of every pass of the list in order. The drivers
// expect the clock, reset, pass list and knobs of tb_bz_pe in the enclosing
// scope.
`define BZ_PE_CFG_DRIVER(VALID, READY, DATA, SENT, VALUE) \
  initial begin \
    forever begin \
      int next; \
      bz_pe_pass p; \
      @(posedge clk); \
      if (!rst_n || restart || drop) begin \
        VALID <= 1'b0; \
        if (restart) SENT <= 0; \
      end else begin \
        next = SENT; \
        if (VALID && READY) next++; \
        SENT <= next; \
        if (!VALID || READY) begin \
          if (next < pass_count && !chance(gap_percent)) begin \
            p = passes[next]; \
            VALID <= 1'b1; \
            DATA  <= p.VALUE(); \
          end else begin \
            VALID <= 1'b0; \
          end \
        end \
      end \
    end \
  end

// Offers the COUNT items of every pass for which CARRIES holds, each from
// the method VALUE. The items of a pass wait until GATE holds.
`define BZ_PE_STREAM_DRIVER(VALID, READY, DATA, PASS, ITEM, COUNT, CARRIES, GATE, VALUE) \
  initial begin \
    forever begin \
      int pass_index; \
      int item_index; \
      bz_pe_pass p; \
      @(posedge clk); \
      if (!rst_n || restart || drop) begin \
        VALID <= 1'b0; \
        if (restart) begin \
          PASS <= 0; \
          ITEM <= 0; \
        end \
      end else begin \
        pass_index = PASS; \
        item_index = ITEM; \
        if (VALID && READY) begin \
          p = passes[pass_index]; \
          item_index++; \
          if (item_index == p.COUNT()) begin \
            pass_index++; \
            item_index = 0; \
          end \
        end \
        while (pass_index < pass_count) begin \
          p = passes[pass_index]; \
          if (CARRIES) break; \
          pass_index++; \
        end \
        PASS <= pass_index; \
        ITEM <= item_index; \
        if (!VALID || READY) begin \
          if (pass_index < pass_count && GATE && !chance(gap_percent)) begin \
            p = passes[pass_index]; \
            VALID <= 1'b1; \
            DATA  <= p.VALUE(item_index); \
          end else begin \
            VALID <= 1'b0; \
          end \
        end \
      end \
    end \
  end

`endif
