// States and records shared by the line arbiter's modules
package tbt_line_arb_pkg;
  import tbt_pkg::*;

  localparam int unsigned NUM_LINES = 2;

  // Event sources, lowest drained first; the silence windows follow from EVT_STALE_SRC
  localparam int unsigned EVT_BAD_A = 0;
  localparam int unsigned EVT_GAP_SRC = 2;
  localparam int unsigned EVT_REPLAY_SRC = 3;
  localparam int unsigned EVT_STALE_SRC = 4;

  // Descriptor of a frame held in a line's replay buffer
  typedef enum logic [1:0] {
    SLOT_FREE   = 2'd0,
    SLOT_PROV   = 2'd1,
    SLOT_HELD   = 2'd2,
    SLOT_FLIGHT = 2'd3
  } slot_state_e;

  typedef struct packed {
    slot_state_e          state;
    logic [CHANNEL_W-1:0] channel;
    logic [SEQ_W-1:0]     seq;
    logic                 known;
    logic                 good;
    logic                 second;
    logic                 started;
  } desc_t;

  // Where a landed frame goes
  typedef enum logic [1:0] {
    ROUTE_WAIT  = 2'd0,
    ROUTE_LIVE  = 2'd1,
    ROUTE_STORE = 2'd2,
    ROUTE_DROP  = 2'd3
  } route_e;

endpackage
