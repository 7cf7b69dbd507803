// =============================================================================
// wtt_tb_pkg.sv : testbench types
// =============================================================================

package wtt_tb_pkg;
  import wtt_pkg::*;

  // Exchange record as read over APB
  typedef struct {
    logic [15:0] seq;
    logic [7:0]  local_epoch;
    logic [7:0]  remote_epoch;
    logic        coarse;
    logic        offset_wide;
    longint      delay;
    longint      offset;
    longint      rtt;
    longint      offset_sec;
    longint      offset_subsec;
    wtt_time_t   t[4];
  } apb_rec_t;

  // ===========================================================================
  // Link model records and character edits
  // ===========================================================================

  // One marker that left a node
  typedef struct {
    wtt_kind_e   kind;
    logic [7:0]  seq;
    logic [15:0] seq16;
    longint      tx_fs;
    wtt_stamp_t  tx_stamp;
    bit          edited;
    bit          dropped;
    logic [31:0] wire_word;  // {byte 2, byte 1, type, K28.5} as sent
    longint      rx_fs;      // K28.5 at the PCS boundary, lane 0 and bitslip 0; -1 if never
    int unsigned rx_bitslip;
    int unsigned rx_lane;
  } mark_inst_t;

  // One message that left a node, by its header
  typedef struct {
    wtt_kind_e   kind;
    logic [15:0] seq;
    longint      fs;
  } msg_log_t;

  // Character edits of the link model, each applied to one matching word
  typedef enum int {
    TargetSync,
    TargetDelayReq,
    TargetFollowUp,
    TargetDelayResp,
    TargetMsgWord,
    TargetIdle,
    TargetType
  } edit_target_e;

  typedef enum int {
    EditSet,      // character value replaced, no code error
    EditAdd,      // value plus a constant, no code error
    EditSetData,  // K28.5 replaced by a data character, no code error
    EditCodeErr,  // code error flagged on the character
    EditDrop      // whole word lost, IDLE in its place
  } edit_mode_e;

  typedef struct {
    edit_target_e target;
    wtt_kind_e    msg_kind;    // TargetMsgWord
    int           msg_word;    // TargetMsgWord, 1 (info) to 8 (check)
    int           seq;         // -1 any, 8 bits for markers, 16 bits for headers
    logic [7:0]   type_code;   // TargetType
    int           skip;        // matching words left alone first
    int           char_index;  // 0 K28.5, 1 type, 2 byte 1, 3 byte 2
    edit_mode_e   mode;
    logic [7:0]   value;
  } edit_rule_t;

  typedef struct {
    longint      fs;
    logic [31:0] original;
    logic [31:0] changed;
    int          inst;  // marker entry, -1 for other words
    edit_mode_e  mode;
  } edit_log_t;

endpackage
