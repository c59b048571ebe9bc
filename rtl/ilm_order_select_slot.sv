module ilm_order_select_slot
  import ilm_pkg::*;
#(
    parameter  int unsigned Layers    = 8,
    parameter  int unsigned LayerCntW = 4,
    parameter  int unsigned Candidate = 0,
    parameter  int unsigned Beats     = 1,
    localparam int unsigned RowW      = (Layers > 1) ? $clog2(Layers) : 1,
    localparam int unsigned BeatW     = (Beats > 1) ? $clog2(Beats) : 1,
    localparam int unsigned PiW       = OrderPsiW - 1,
    localparam int unsigned IotaW     = QrW + 1,
    localparam int unsigned GainW     = 2
) (
    input logic clk,
    // verilator lint_off SYNCASYNCNET
    // disable iff in the assertions counts as a synchronous use of rst_n
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    input logic                 start,
    input logic [LayerCntW-1:0] layers,
    input logic [    GainW-1:0] gain_shift,
    input logic                 gain_unbounded,

    input logic                        row_valid,
    input logic        [     RowW-1:0] row_index,
    input logic signed [OrderPsiW-1:0] row_own,

    output logic           req_pending,
    output logic [PiW-1:0] req_value,
    input  logic           req_grant,

    input logic                    iota_valid,
    input logic        [IotaW-1:0] iota_value,
    input logic signed [ ExpW-1:0] iota_exponent,

    input logic              x_issue,
    input logic              d_issue,
    input logic              issue_last,
    input logic [Layers-1:0] d_need,
    input logic [Layers-1:0] coef_written,
    input logic              pass_start,
    input logic              pass_end,
    input logic              picked,
    input logic [  RowW-1:0] chosen,
    input logic [   PiW-1:0] chosen_pi,

    output logic                     active,
    output logic                     x_want,
    output logic                     d_want,
    output logic        [ BeatW-1:0] x_beat,
    output logic        [ BeatW-1:0] d_beat,
    output logic                     pass_pending,
    output logic        [  RowW-1:0] pivot,
    output logic        [  RowW-1:0] next_pivot,
    output logic        [Layers-1:0] open_rows,
    output logic        [ IotaW-1:0] iota,
    output logic signed [  ExpW-1:0] exponent,
    output logic                     done,
    output logic        [   PiW-1:0] metric
);

  typedef enum logic [2:0] {
    CHAIN_IDLE,
    CHAIN_LOAD,
    CHAIN_REQ,
    CHAIN_RSP,
    CHAIN_X,
    CHAIN_D,
    CHAIN_PICK
  } chain_e;

  localparam logic [RowW-1:0] Own = RowW'(Candidate);

  function automatic logic [PiW-1:0] floor_one(logic signed [OrderPsiW-1:0] value);
    return (value < 1) ? PiW'(1) : PiW'(value);
  endfunction

  chain_e chain;
  logic [Layers-1:0] coef_ready;
  logic row_ready;
  logic [RowW-1:0] open_count;
  logic own_row;

  assign own_row = row_valid && row_index == Own;
  assign x_want  = chain == CHAIN_X && row_ready;
  assign d_want  = chain == CHAIN_D && (coef_ready & d_need) == d_need;

  // step program: request pi, x and c of the open rows, updated diagonal, pick of the next pivot.
  // A row pass, which rebuilds the pivot row, runs beside the next request.

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chain <= CHAIN_IDLE;
      x_beat <= '0;
      d_beat <= '0;
      coef_ready <= '0;
      active <= 1'b0;
      row_ready <= 1'b0;
      pass_pending <= 1'b0;
      req_pending <= 1'b0;
      done <= 1'b0;
    end else begin
      if (start) begin
        chain <= (Candidate < 32'(layers)) ? CHAIN_LOAD : CHAIN_IDLE;
        active <= Candidate < 32'(layers);
        row_ready <= 1'b0;
        pass_pending <= 1'b0;
        req_pending <= 1'b0;
        done <= 1'b0;
        coef_ready <= '0;
      end
      case (chain)
        CHAIN_LOAD: begin
          if (own_row) begin
            chain <= CHAIN_REQ;
            req_pending <= 1'b1;
            row_ready <= 1'b1;
          end
        end
        CHAIN_REQ: begin
          if (req_grant) begin
            chain <= CHAIN_RSP;
            req_pending <= 1'b0;
          end
        end
        CHAIN_RSP: begin
          if (iota_valid) begin
            chain  <= CHAIN_X;
            x_beat <= '0;
          end
        end
        CHAIN_X: begin
          if (x_issue) begin
            x_beat <= x_beat + 1'b1;
            if (issue_last) begin
              chain  <= CHAIN_D;
              d_beat <= '0;
            end
          end
        end
        CHAIN_D: begin
          if (d_issue) begin
            d_beat <= d_beat + 1'b1;
            if (issue_last) begin
              chain <= CHAIN_PICK;
              coef_ready <= '0;
              if (open_count > 1) begin
                pass_pending <= 1'b1;
                row_ready <= 1'b0;
              end
            end
          end
        end
        CHAIN_PICK: begin
          if (picked) begin
            if (open_count > 1) begin
              chain <= CHAIN_REQ;
              req_pending <= 1'b1;
            end else begin
              chain <= CHAIN_IDLE;
              done  <= 1'b1;
            end
          end
        end
        default: ;
      endcase
      if (coef_written != '0) begin
        coef_ready <= coef_ready | coef_written;
      end
      if (pass_start) begin
        pass_pending <= 1'b0;
      end
      if (pass_end) begin
        row_ready <= 1'b1;
      end
    end
  end

  // pivot, open rows, metric and the pi of the next request

  always_ff @(posedge clk) begin
    if (start) begin
      pivot <= Own;
      for (int row = 0; row < Layers; row++) begin
        open_rows[row] <= row < 32'(layers) && row != Candidate;
      end
      open_count <= RowW'(32'(layers) - 1);
    end
    if (chain == CHAIN_LOAD && own_row) begin
      req_value <= floor_one(row_own);
      metric <= gain_unbounded ? '0 : floor_one(row_own) >> gain_shift;
    end
    if (picked) begin
      next_pivot <= chosen;
      req_value  <= chosen_pi;
      if (chosen_pi > metric) begin
        metric <= chosen_pi;
      end
    end
    if (pass_end) begin
      pivot <= next_pivot;
      open_rows[next_pivot] <= 1'b0;
      open_count <= open_count - 1'b1;
    end
    if (iota_valid && chain == CHAIN_RSP) begin
      iota <= iota_value;
      exponent <= iota_exponent;
    end
  end

`ifndef SYNTHESIS
  // the pass rebuilds the pivot row from p', so p' must be known before the pass writes a row
  ilm_order_select_slot_pass_after_pick :
  assert property (@(posedge clk) disable iff (!rst_n)
      pass_end |-> chain != CHAIN_D && chain != CHAIN_PICK);

  ilm_order_select_slot_one_event :
  assert property (@(posedge clk) disable iff (!rst_n) !(x_issue && d_issue));
`endif

endmodule
