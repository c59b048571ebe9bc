module ilm_formal_frame
  import ilm_pkg::*;
  import ilm_formal_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input ilm_formal_walk_stim_t ul_stim,
    input ilm_formal_walk_stim_t dl_stim,
    input ilm_formal_walk_stim_t wide_stim
);

  logic ul_table;
  logic ul_named;
  logic ul_after;
  logic ul_walk;
  logic ul_hold_index;
  logic ul_hold_sos;

  ilm_formal_walk #(
      .Downlink(1'b0)
  ) u_ul (
      .clk          (clk),
      .rst_n        (rst_n),
      .stim         (ul_stim),
      .table_ok     (ul_table),
      .named_ok     (ul_named),
      .after_ok     (ul_after),
      .walk_ok      (ul_walk),
      .hold_index_ok(ul_hold_index),
      .hold_sos_ok  (ul_hold_sos)
  );

  logic dl_table;
  logic dl_named;
  logic dl_after;
  logic dl_walk;
  logic dl_hold_index;
  logic dl_hold_sos;

  ilm_formal_walk #(
      .Downlink(1'b1)
  ) u_dl (
      .clk          (clk),
      .rst_n        (rst_n),
      .stim         (dl_stim),
      .table_ok     (dl_table),
      .named_ok     (dl_named),
      .after_ok     (dl_after),
      .walk_ok      (dl_walk),
      .hold_index_ok(dl_hold_index),
      .hold_sos_ok  (dl_hold_sos)
  );

  logic wide_table;
  logic wide_named;
  logic wide_after;
  logic wide_walk;
  logic wide_hold_index;
  logic wide_hold_sos;

  ilm_formal_walk #(
      .Cfg     (FormalWideCfg),
      .Downlink(1'b0)
  ) u_wide (
      .clk          (clk),
      .rst_n        (rst_n),
      .stim         (wide_stim),
      .table_ok     (wide_table),
      .named_ok     (wide_named),
      .after_ok     (wide_after),
      .walk_ok      (wide_walk),
      .hold_index_ok(wide_hold_index),
      .hold_sos_ok  (wide_hold_sos)
  );

  // the solver starts from any register values, so the first step is held in reset
  logic formal_started = 1'b0;

  always_ff @(posedge clk) begin
    formal_started <= 1'b1;
  end

  always_comb begin
    if (!formal_started) begin
      assume (!rst_n);
    end
  end

  // the scheduler's commit checks give every active slot a legal allocation table
  ilm_formal_frame_ul_table :
  assume property (@(posedge clk) !rst_n || ul_table);
  ilm_formal_frame_dl_table :
  assume property (@(posedge clk) !rst_n || dl_table);
  ilm_formal_frame_wide_table :
  assume property (@(posedge clk) !rst_n || wide_table);

  ilm_formal_frame_ul_named :
  assert property (@(posedge clk) !rst_n || ul_named);
  ilm_formal_frame_ul_after :
  assert property (@(posedge clk) !rst_n || ul_after);
  ilm_formal_frame_ul_walk :
  assert property (@(posedge clk) !rst_n || ul_walk);

  ilm_formal_frame_dl_named :
  assert property (@(posedge clk) !rst_n || dl_named);
  ilm_formal_frame_dl_after :
  assert property (@(posedge clk) !rst_n || dl_after);
  ilm_formal_frame_dl_walk :
  assert property (@(posedge clk) !rst_n || dl_walk);
  ilm_formal_frame_wide_named :
  assert property (@(posedge clk) !rst_n || wide_named);
  ilm_formal_frame_wide_after :
  assert property (@(posedge clk) !rst_n || wide_after);
  ilm_formal_frame_wide_walk :
  assert property (@(posedge clk) !rst_n || wide_walk);

  // twins of ilm_io_frame_hold_index and ilm_io_frame_hold_sos
  ilm_formal_frame_ul_hold_index :
  assert property (@(posedge clk) !rst_n || ul_hold_index);
  ilm_formal_frame_ul_hold_sos :
  assert property (@(posedge clk) !rst_n || ul_hold_sos);
  ilm_formal_frame_dl_hold_index :
  assert property (@(posedge clk) !rst_n || dl_hold_index);
  ilm_formal_frame_dl_hold_sos :
  assert property (@(posedge clk) !rst_n || dl_hold_sos);
  ilm_formal_frame_wide_hold_index :
  assert property (@(posedge clk) !rst_n || wide_hold_index);
  ilm_formal_frame_wide_hold_sos :
  assert property (@(posedge clk) !rst_n || wide_hold_sos);

endmodule
