// Types and constants of the node table.
package bnt_node_table_pkg;

  import bnt_pkg::*;

  localparam int NT_WAY_W = $clog2(NODE_WAYS);
  localparam int NT_FRAMES_W = 32;  // frame count per path, wraps

  typedef struct packed {
    logic                                 valid;
    node_type_e                           node_type;
    logic [NUM_RING-1:0]                  seen;
    logic [NUM_RING-1:0]                  alive;
    logic [MAC_W-1:0]                     mac;
    logic [NUM_RING-1:0][NT_FRAMES_W-1:0] count;
    logic [NUM_RING-1:0][NODE_TICK_W-1:0] stamp;      // node tick of the last frame
  } nt_entry_t;

  typedef nt_entry_t [NODE_WAYS-1:0] nt_set_t;

  typedef enum logic [1:0] {
    NT_OP_LEARN      = 2'd0,
    NT_OP_SCAN       = 2'd1,
    NT_OP_READ_INDEX = 2'd2,
    NT_OP_READ_MAC   = 2'd3
  } nt_op_e;

  // One table operation in flight
  typedef struct packed {
    logic                   valid;
    nt_op_e                 op;
    logic                   path;   // learn: 0 path A, 1 path B
    logic [NODE_SET_W-1:0]  set;
    logic [NT_WAY_W-1:0]    way;    // READ_INDEX
    nt_learn_t              learn;  // learn, and the key of READ_MAC
    logic [NODE_TICK_W-1:0] now;
  } nt_op_t;

  typedef enum logic {
    NT_CLEAR = 1'b0,  // one set zeroed per cycle after a core reset
    NT_RUN   = 1'b1
  } nt_state_e;

  // XOR of the eight 6-bit groups of the MAC
  function automatic logic [NODE_SET_W-1:0] node_set(logic [MAC_W-1:0] mac);
    logic [NODE_SET_W-1:0] set;
    set = '0;
    for (int g = 0; g < MAC_W / NODE_SET_W; g++) begin
      set = set ^ mac[g*NODE_SET_W+:NODE_SET_W];
    end
    return set;
  endfunction

endpackage
