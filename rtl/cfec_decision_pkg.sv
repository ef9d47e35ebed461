// Row geometry and sequencer states shared by the stages of the decision unit.
package cfec_decision_pkg;

  import cfec_pkg::*;

  // ---------------------------------------------------------------------------
  // GEOMETRY
  // ---------------------------------------------------------------------------
  localparam int unsigned ROW_W = DM_ROW_W;
  localparam int unsigned ROWS = DM_ROWS_PER_CB;
  localparam int unsigned ROW_IDX_W = $clog2(ROWS);
  localparam int unsigned POS_W = $clog2(ROW_W);
  localparam int unsigned CNT_W = POS_W + 1;
  localparam int unsigned STAGE_W = K_MAX_DL;  // interleaved bits kept per path
  localparam int unsigned K_IL = K_MAX_DL;
  localparam int unsigned PC_CLASSES = PC_REG_W;

  // ---------------------------------------------------------------------------
  // TYPES
  // ---------------------------------------------------------------------------
  typedef logic [ROW_W-1:0] row_t;
  typedef logic [ROW_IDX_W-1:0] row_idx_t;
  typedef logic [CNT_W-1:0] count_t;
  typedef logic [STAGE_W-1:0] stage_t;

  typedef enum logic [2:0] {
    DS_IDLE   = 3'd0,
    DS_MAP    = 3'd1,
    DS_SCAN   = 3'd2,
    DS_DRAIN  = 3'd3,
    DS_CHECK  = 3'd4,
    DS_SELECT = 3'd5,
    DS_STAGE  = 3'd6,
    DS_SEND   = 3'd7
  } decision_state_e;

endpackage
