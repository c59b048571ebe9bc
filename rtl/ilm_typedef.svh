`ifndef ILM_TYPEDEF_SVH
`define ILM_TYPEDEF_SVH

// Structs whose size follows the configuration. ILM_TYPEDEF_ALL(cfg) declares them in the scope
// that invokes it, which is ilm_top, a testbench or a synthesis wrapper, and the units take them
// as type parameters. Arrays of layers hold cfg.layers entries, entry l at index l.

`define ILM_TYPEDEF_ALL(cfg) \
  typedef struct packed { \
    logic valid; \
    logic dir; \
    logic [ilm_pkg::PrbW-1:0] prb_start; \
    logic [ilm_pkg::PrbW-1:0] prb_count; \
    logic [ilm_pkg::GroupW-1:0] group_first; \
    logic [ilm_pkg::GroupW-1:0] group_count; \
    logic [ilm_pkg::SeqW-1:0] seq_first; \
    logic [ilm_pkg::layer_cnt_w(cfg)-1:0] layers; \
    logic [1:0] mode; \
    logic [3:0] list_size; \
    logic [(cfg).layers-1:0][ilm_pkg::UeW-1:0] layer_ue; \
    logic [(cfg).layers-1:0][3:0] layer_code; \
    logic [ilm_pkg::llr_total_w(cfg)-1:0] llr_total; \
  } ilm_alloc_t; \
 \
  typedef struct packed { \
    logic [ilm_pkg::SeqW-1:0] seq; \
    logic [ilm_pkg::TagW-1:0] tag; \
    logic dir; \
    logic [ilm_pkg::GroupW-1:0] group; \
    logic [2:0] prb_count; \
    logic [ilm_pkg::layer_cnt_w(cfg)-1:0] layers; \
    logic [1:0] mode; \
    logic [3:0] list_size; \
    logic [(cfg).layers-1:0][ilm_pkg::UeW-1:0] layer_ue; \
    logic [(cfg).layers-1:0][3:0] layer_code; \
    logic [ilm_pkg::SlotMantW-1:0] sigma_mant; \
    logic [5:0] sigma_exp; \
  } ilm_job_t; \
 \
  typedef struct packed { \
    logic [ilm_pkg::qr_lane_w(cfg)-1:0] lane; \
    logic header; \
    ilm_job_t job; \
    logic [1:0] prb; \
    logic [ilm_pkg::layer_w(cfg)-1:0] column; \
    logic [1:0] beat; \
    logic zero; \
    logic signed [ilm_pkg::CeExpW-1:0] exponent; \
    logic [ilm_pkg::ports_per_beat(cfg)-1:0][2*ilm_pkg::SampleW-1:0] data; \
    logic last; \
  } ilm_ce_beat_t; \
 \
  typedef struct packed { \
    ilm_job_t job; \
    logic signed [ilm_pkg::ExpW-1:0] exponent; \
    logic [(cfg).layers-1:0][ilm_pkg::layer_w(cfg)-1:0] perm; \
    logic [ilm_pkg::QrW-1:0] sigma; \
    logic [(cfg).layers-1:0][ilm_pkg::QrW-1:0] inv_r_mant; \
    logic [(cfg).layers-1:0][ilm_pkg::ExpW-1:0] inv_r_exp; \
    logic saturated; \
  } ilm_qr_header_t; \
 \
  typedef struct packed { \
    ilm_pkg::ilm_qr_word_e kind; \
    logic [ilm_pkg::qr_row_w(cfg)-1:0] row; \
    logic [(cfg).layers-1:0][2*ilm_pkg::QrW-1:0] data; \
    ilm_qr_header_t header; \
    logic last; \
  } ilm_qr_word_t; \
 \
  typedef struct packed { \
    ilm_job_t job; \
    logic signed [ilm_pkg::ExpW-1:0] exponent; \
    logic [(cfg).layers-1:0][ilm_pkg::layer_w(cfg)-1:0] perm; \
    logic [ilm_pkg::QrW-1:0] sigma; \
    logic [(cfg).layers-1:0][ilm_pkg::QrW-1:0] inv_r_mant; \
    logic [(cfg).layers-1:0][ilm_pkg::ExpW-1:0] inv_r_exp; \
    logic singular; \
    logic [(cfg).layers-1:0][ilm_pkg::OrderHW-1:0] row_h; \
    logic [(cfg).layers-1:0][ilm_pkg::OrderMuW-1:0] row_mu; \
    logic first_valid; \
    logic [ilm_pkg::layer_w(cfg)-1:0] first; \
    logic [(cfg).layers-1:0][ilm_pkg::layer_w(cfg)-1:0] pivot; \
    logic [(cfg).layers-1:0] row_live; \
    logic [(cfg).layers-1:0][ilm_pkg::layer_w(cfg)-1:0] row_layer; \
    logic [(cfg).layers-1:0][ilm_pkg::OrderGainW-1:0] row_gain; \
    logic [(cfg).layers-1:0][ilm_pkg::OrderRowExpW-1:0] row_exp; \
    logic [(cfg).layers-1:0][ilm_pkg::WeightMantW-1:0] w_mant; \
    logic [(cfg).layers-1:0][ilm_pkg::WeightShiftW-1:0] w_shift; \
    logic [(cfg).layers-1:0][ilm_pkg::WeightMantW-1:0] v_mant; \
    logic [(cfg).layers-1:0][ilm_pkg::WeightShiftW-1:0] v_shift; \
    logic [(cfg).layers-1:0][ilm_pkg::OrderGainW-1:0] fb_gain; \
    logic [(cfg).layers-1:0][ilm_pkg::ExpW-1:0] fb_exp; \
  } ilm_order_token_t; \
 \
  typedef struct packed { \
    ilm_job_t job; \
    logic signed [ilm_pkg::ExpW-1:0] exponent; \
    logic [(cfg).layers-1:0][ilm_pkg::layer_w(cfg)-1:0] perm; \
    logic [4:0] lambda; \
    logic singular; \
    logic [ilm_pkg::OmegaW-1:0] omega_or; \
  } ilm_prec_job_t; \
 \
  typedef struct packed { \
    logic [ilm_pkg::SeqW-1:0] seq; \
    logic [ilm_pkg::GroupW-1:0] group; \
    logic [6:0] word; \
    logic [ilm_pkg::ws_word_w(cfg)-1:0] data; \
    logic last; \
  } ilm_ws_write_t; \
 \
  typedef struct packed { \
    logic [ilm_pkg::GroupW-1:0] group; \
    logic [6:0] word; \
    logic [ilm_pkg::ws_word_w(cfg)-1:0] data; \
    logic last; \
  } ilm_ws_rsp_t; \
 \
  typedef struct packed { \
    logic [ilm_pkg::WordW-2*ilm_pkg::ExpW-(cfg).layers*ilm_pkg::layer_w(cfg) \
        -ilm_pkg::layer_w(cfg)-ilm_pkg::layer_cnt_w(cfg)-7-1:0] rsvd; \
    logic signed [ilm_pkg::ExpW-1:0] feedback_shift; \
    logic [(cfg).layers-1:0][ilm_pkg::layer_w(cfg)-1:0] perm; \
    logic [ilm_pkg::layer_w(cfg)-1:0] list_layer; \
    logic [3:0] list_size; \
    logic [ilm_pkg::layer_cnt_w(cfg)-1:0] layers; \
    logic [1:0] mode; \
    logic signed [ilm_pkg::ExpW-1:0] filter_shift; \
    logic valid; \
  } ilm_group_rec_t; \
 \
  typedef struct packed { \
    logic [ilm_pkg::WordW-ilm_pkg::layer_cnt_w(cfg)-ilm_pkg::ExpW-1-1:0] rsvd; \
    logic [ilm_pkg::layer_cnt_w(cfg)-1:0] layers; \
    logic signed [ilm_pkg::ExpW-1:0] precoder_shift; \
    logic valid; \
  } ilm_dl_rec_t; \
 \
  typedef struct packed { \
    ilm_pkg::ilm_vec_tag_t tag; \
    logic [1:0] beat; \
    logic last_beat; \
    logic [ilm_pkg::beat_entries(cfg)-1:0][2*ilm_pkg::SampleW-1:0] data; \
  } ilm_vec_beat_t; \
 \
  typedef struct packed { \
    ilm_pkg::ilm_vec_tag_t tag; \
    logic [(cfg).layers-1:0][2*ilm_pkg::ZPartW-1:0] z; \
  } ilm_layer_vec_t; \
 \
  typedef struct packed { \
    ilm_pkg::ilm_vec_tag_t tag; \
    logic [(cfg).layers-1:0][ilm_pkg::MaxBitsPerSymbol-1:0][ilm_pkg::LlrW-1:0] llr; \
    logic [(cfg).layers-1:0][3:0] bits; \
    logic [(cfg).layers-1:0][ilm_pkg::UeW-1:0] ue; \
  } ilm_llr_vec_t; \
 \
  typedef struct packed { \
    logic active; \
    logic sat; \
    logic [ilm_pkg::CostW-1:0] cost; \
    logic [(cfg).layers-1:0][2*ilm_pkg::LevelW-1:0] x; \
    logic [(cfg).layers-1:0][2*ilm_pkg::ZPartW-1:0] u; \
  } ilm_cand_t; \
 \
  typedef struct packed { \
    logic [1:0] mode; \
    logic [ilm_pkg::layer_cnt_w(cfg)-1:0] layers; \
    logic [(cfg).layers-1:0][ilm_pkg::layer_w(cfg)-1:0] perm; \
    ilm_pkg::ilm_layer_rec_t [(cfg).layers-1:0] layer; \
  } ilm_det_rec_t; \
 \
  typedef struct packed { \
    ilm_pkg::ilm_vec_tag_t tag; \
    logic [(cfg).layers-1:0][2*ilm_pkg::ZPartW-1:0] z; \
    ilm_det_rec_t rec; \
  } ilm_det_vec_t; \
 \
  typedef struct packed { \
    logic [ilm_pkg::IncW-1:0] sfa_sat; \
    logic [ilm_pkg::IncW-1:0] llr_clip; \
    logic [ilm_pkg::IncW-1:0] tx_clip; \
    logic [ilm_pkg::weight_inc_w(cfg)-1:0] weight_sat; \
    logic [ilm_pkg::IncW-1:0] detect_sat; \
  } ilm_count_inc_t;

`endif
