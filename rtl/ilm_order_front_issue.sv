module ilm_order_front_issue #(
    parameter  int unsigned Layers = 8,
    parameter  int unsigned Lanes  = 8,
    localparam int unsigned Chunks = (Layers + Lanes - 1) / Lanes,
    localparam int unsigned RowW   = $clog2(Layers),
    localparam int unsigned ChunkW = (Chunks > 1) ? $clog2(Chunks) : 1
) (
    input logic clk,
    input logic rst_n,

    input logic          start,
    input logic [RowW:0] layers,
    input logic          lmmse,
    input logic          with_psi,

    input logic              sched_valid,
    input logic              sched_done,
    input logic [Layers-1:0] tau_ready,
    input logic [Layers-1:0] zeta_ready,
    input logic [Layers-1:0] omega_ready,
    input logic              dev_done,

    output logic inv_enable,
    output logic zeta,
    output logic noise,
    output logic dev,
    output logic correct,
    output logic norm,
    output logic psi,

    output logic [  RowW-1:0] row,
    output logic [  RowW-1:0] col,
    output logic [ChunkW-1:0] chunk,
    output logic              first,
    output logic              last,
    output logic              closing,
    output logic              scalar_new,
    output logic              q_request
);

  localparam int unsigned LaneShift = $clog2(Lanes);

  typedef enum logic [2:0] {
    PH_INV,
    PH_DEV,
    PH_WAIT_DEV,
    PH_CORRECT,
    PH_TAIL,
    PH_END
  } phase_e;

  function automatic logic [ChunkW-1:0] chunk_of(logic [RowW:0] position);
    return ChunkW'(position >> LaneShift);
  endfunction

  phase_e              phase;
  logic   [    RowW:0] count;
  logic   [ChunkW-1:0] last_chunk;
  logic   [  RowW-1:0] last_row;
  logic                zeta_active;
  logic   [  RowW-1:0] zeta_row;
  logic   [ChunkW-1:0] zeta_chunk;
  logic                noise_active;
  logic   [  RowW-1:0] loop_row;
  logic   [  RowW-1:0] loop_col;
  logic   [ChunkW-1:0] loop_chunk;
  logic                chunk_end;
  logic                row_end;
  logic                col_end;
  logic                row_zero;

  assign last_row = RowW'(count - 1'b1);
  assign chunk_end = loop_chunk == last_chunk;
  assign row_end = loop_row == last_row;
  assign col_end = loop_col == last_row;
  assign row_zero = loop_row == '0;

  // The inverse has the lanes whenever a step is ready. Rows of zeta, each once its row of tau
  // is written, and then the noise passes j = L-1 down to 1, each once its row of zeta is
  // written, take the cycles it leaves.

  assign inv_enable = phase == PH_INV;
  assign zeta = phase == PH_INV && !sched_valid && zeta_active && tau_ready[zeta_row];
  assign noise = phase == PH_INV && !sched_valid && !zeta && noise_active && zeta_ready[loop_col];
  assign dev = phase == PH_DEV && zeta_ready[0];
  assign correct = phase == PH_CORRECT;
  assign norm = phase == PH_TAIL && lmmse;
  assign psi = phase == PH_TAIL && !lmmse
      && (loop_chunk != '0 || (omega_ready[loop_row] && omega_ready[loop_col]));

  assign row = zeta ? zeta_row : loop_row;
  assign col = zeta ? zeta_row : loop_col;
  assign chunk = zeta ? zeta_chunk : loop_chunk;
  assign scalar_new = loop_chunk == chunk_of((RowW + 1)'(loop_row));

  always_comb begin
    first   = 1'b0;
    last    = 1'b0;
    closing = 1'b0;
    case (phase)
      PH_INV, PH_DEV: begin
        first = zeta || loop_col == loop_row;
        last  = zeta || phase == PH_DEV;
      end
      PH_CORRECT: begin
        first   = loop_col == loop_row;
        last    = col_end;
        closing = col_end && chunk_end && row_zero && !lmmse && !with_psi;
      end
      PH_TAIL: begin
        if (lmmse) begin
          first   = loop_chunk == chunk_of((RowW + 1)'(loop_row));
          last    = chunk_end;
          closing = chunk_end && row_end;
        end else begin
          first   = loop_chunk == '0;
          last    = chunk_end;
          closing = chunk_end && col_end && row_zero;
        end
      end
      default: ;
    endcase
  end

  assign q_request = correct && col_end && chunk_end && row_zero && lmmse;

  // rows of zeta: L-1 down to 0, chunks from the one holding the diagonal

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      zeta_active <= 1'b0;
      zeta_row    <= '0;
      zeta_chunk  <= '0;
    end else if (start) begin
      zeta_active <= 1'b1;
      zeta_row    <= RowW'(layers - 1'b1);
      zeta_chunk  <= chunk_of(layers - 1'b1);
    end else if (zeta) begin
      if (zeta_chunk == last_chunk) begin
        zeta_active <= zeta_row != '0;
        zeta_row    <= zeta_row - 1'b1;
        zeta_chunk  <= chunk_of((RowW + 1)'(zeta_row) - 1'b1);
      end else begin
        zeta_chunk <= zeta_chunk + 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase        <= PH_END;
      noise_active <= 1'b0;
      count        <= '0;
      last_chunk   <= '0;
      loop_row     <= '0;
      loop_col     <= '0;
      loop_chunk   <= '0;
    end else if (start) begin
      phase        <= PH_INV;
      noise_active <= layers > 1;
      count        <= layers;
      last_chunk   <= chunk_of(layers - 1'b1);
      loop_row     <= RowW'(layers - 1'b1);
      loop_col     <= RowW'(layers - 1'b1);
      loop_chunk   <= chunk_of(layers - 1'b1);
    end else begin
      case (phase)
        PH_INV: begin
          if (noise) begin
            if (chunk_end) begin
              if (row_end) begin
                if (loop_col == RowW'(1)) begin
                  noise_active <= 1'b0;
                end else begin
                  loop_col   <= loop_col - 1'b1;
                  loop_row   <= loop_col - 1'b1;
                  loop_chunk <= chunk_of((RowW + 1)'(loop_col) - 1'b1);
                end
              end else begin
                loop_row   <= loop_row + 1'b1;
                loop_chunk <= chunk_of((RowW + 1)'(loop_row) + 1'b1);
              end
            end else begin
              loop_chunk <= loop_chunk + 1'b1;
            end
          end
          if (sched_done && !zeta_active && !noise_active) begin
            phase      <= PH_DEV;
            loop_row   <= '0;
            loop_col   <= '0;
            loop_chunk <= '0;
          end
        end
        PH_DEV: begin
          if (dev) begin
            if (chunk_end) begin
              if (row_end) begin
                phase <= PH_WAIT_DEV;
              end else begin
                loop_row   <= loop_row + 1'b1;
                loop_chunk <= chunk_of((RowW + 1)'(loop_row) + 1'b1);
              end
            end else begin
              loop_chunk <= loop_chunk + 1'b1;
            end
          end
        end
        PH_WAIT_DEV: begin
          if (dev_done) begin
            phase      <= PH_CORRECT;
            loop_row   <= last_row;
            loop_col   <= last_row;
            loop_chunk <= '0;
          end
        end
        PH_CORRECT: begin
          // rows k = L-1 down to 0, chunks of columns b, then j = k to L-1
          if (col_end) begin
            if (chunk_end) begin
              loop_chunk <= '0;
              if (row_zero) begin
                phase    <= (lmmse || with_psi) ? PH_TAIL : PH_END;
                loop_row <= lmmse ? '0 : last_row;
                loop_col <= last_row;
              end else begin
                loop_row <= loop_row - 1'b1;
                loop_col <= loop_row - 1'b1;
              end
            end else begin
              loop_col   <= loop_row;
              loop_chunk <= loop_chunk + 1'b1;
            end
          end else begin
            loop_col <= loop_col + 1'b1;
          end
        end
        PH_TAIL: begin
          if (norm) begin
            // rows k = 0 to L-1, chunks from the one holding k
            if (chunk_end) begin
              if (row_end) begin
                phase <= PH_END;
              end else begin
                loop_row   <= loop_row + 1'b1;
                loop_chunk <= chunk_of((RowW + 1)'(loop_row) + 1'b1);
              end
            end else begin
              loop_chunk <= loop_chunk + 1'b1;
            end
          end else if (psi) begin
            // pairs i = L-1 down to 0, j = i to L-1, each over every chunk of b
            if (chunk_end) begin
              loop_chunk <= '0;
              if (col_end) begin
                if (row_zero) begin
                  phase <= PH_END;
                end else begin
                  loop_row <= loop_row - 1'b1;
                  loop_col <= loop_row - 1'b1;
                end
              end else begin
                loop_col <= loop_col + 1'b1;
              end
            end else begin
              loop_chunk <= loop_chunk + 1'b1;
            end
          end
        end
        default: ;
      endcase
    end
  end

`ifndef SYNTHESIS
  // assertions

  ilm_order_front_issue_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {zeta, noise, dev, correct, norm, psi}
  ));

  ilm_order_front_issue_noise_order :
  assert property (@(posedge clk) disable iff (!rst_n) noise |-> loop_col <= loop_row);

  ilm_order_front_issue_zeta_row :
  assert property (@(posedge clk) disable iff (!rst_n) zeta |-> !zeta_ready[zeta_row]);
`endif

endmodule
