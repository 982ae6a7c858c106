// Entries of the lock table, shared by its sub-blocks

package smn_lock_pkg;

  import smn_pkg::*;
  import smn_slice_pkg::*;

  // Successor of a line lock. in_b says which slot of a tracker successor
  // holds the line, so that a way lock handed down lands in the right place.
  typedef struct packed {
    logic    valid;
    holder_t holder;
    logic    in_b;
  } link_t;

  typedef struct packed {
    logic valid;
    way_t way;
  } way_lock_t;

  // Next miss in the queue of the way a tracker holds or waits for
  typedef struct packed {
    logic        valid;
    tracker_id_t id;
  } way_link_t;

endpackage
