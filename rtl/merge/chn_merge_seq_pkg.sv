// =============================================================================
// chn_merge_seq_pkg.sv : merge sequencer internal bundles
// =============================================================================

package chn_merge_seq_pkg;

  import chn_pkg::*;
  import chn_merge_pkg::*;

  // ===========================================================================
  // Step bookkeeping and sequencer
  // ===========================================================================

  // Running entry and the step decisions
  typedef struct packed {
    logic                  take;
    logic                  resume;
    logic                  ahead;
    logic                  hold;
    logic                  lent;
    logic                  done;
    delta_route_t          entry;
    logic [1:0]            target;
    logic [G1_INDEX_W-1:0] group;
  } step_ctl_t;

  // Sequencer states the bookkeeping follows
  typedef struct packed {
    logic       idle;
    logic       closing;
    logic       build;
    logic       alloc_done;
    logic       write;
    logic       parent;
    logic       reloc_done;
    logic [1:0] take_level;
  } seq_event_t;

  // Node of the step, for the allocation and the lent block records
  typedef struct packed {
    logic [1:0]             level;
    logic                   alloc_chunk;
    logic [CLASS_W-1:0]     alloc_class;
    pool_e                  leaf_pool;
    pool_e                  chunk_pool;
    ram_e                   chunk_ram;
    logic [POS_COUNT_W-1:0] new_words;
    logic [2:0]             new_chunk_words;
    logic                   new_dense;
    logic [POOL_ADDR_W-1:0] group_addr;
    logic [POOL_ADDR_W-1:0] segment_new;
    logic [POS_COUNT_W-1:0] ref_index;
    logic                   up_pointer;
    logic                   parent_pointer;
    logic [POOL_ADDR_W-1:0] parent_addr;
    logic [1:0]             parent_lane;
  } node_ref_t;

  // ===========================================================================
  // Sequencer and node access
  // ===========================================================================

  // Node registers and the states that push requests
  typedef struct packed {
    logic                   load_header;
    logic                   load_segment;
    logic                   walk_read;
    logic                   write;
    logic                   commit;
    logic [1:0]             level;
    ram_e                   leaf_ram;
    ram_e                   chunk_ram;
    ram_e                   cover_ram;
    logic                   dense;
    logic [POOL_ADDR_W-1:0] addr;
    logic [POOL_ADDR_W-1:0] base;
    logic [POS_COUNT_W-1:0] count;
    route_t                 cover_route;
    logic [POOL_ADDR_W-1:0] walk_addr;
    logic [POS_COUNT_W-1:0] push_count;
    logic [POS_COUNT_W-1:0] rsp_count;
    logic [2:0]             chunk_count;
    logic                   cover_done;
    logic                   alloc_chunk;
    logic [POOL_ADDR_W-1:0] segment_new;
    logic [POOL_ADDR_W-1:0] chunk_new;
    ram_e                   commit_ram;
    logic [POOL_ADDR_W-1:0] commit_addr;
    logic [RAM_DATA_W-1:0]  commit_data;
    logic [POOL_ADDR_W-1:0] group_addr;
    logic [HEAD_W-1:0]      position;
  } node_state_t;

  // Node geometry, read data and pushes seen by the sequencer
  typedef struct packed {
    logic [2:0]             header_words;
    logic [POS_COUNT_W-1:0] old_words;
    logic [POS_COUNT_W-1:0] new_words;
    logic [2:0]             new_chunk_words;
    logic                   new_dense;
    logic                   header_rsp;
    logic                   cover_rsp;
    logic                   leaf_rsp;
    logic [RAM_DATA_W-1:0]  header_data;
    route_t                 cover_route;
    leaf_word_t             walk_word;
    logic                   header_push;
    logic                   segment_push;
    logic                   walk_push;
    logic                   read_issue;
    logic                   chunk_push;
    logic                   cover_copy_push;
    code_word_t             group_word;
    logic [CLASS_W-1:0]     alloc_class;
    logic [POS_COUNT_W-1:0] ref_index;
    logic                   commit_clear;
  } node_view_t;

  // ===========================================================================
  // Sequencer and node write, commit and free
  // ===========================================================================

  // First state of a write or commit started by the sequencer
  typedef enum logic [1:0] {
    STORE_ALLOC,
    STORE_WRITE,
    STORE_BARRIER,
    STORE_NEXT
  } store_entry_e;

  // Start, commit word and staged frees from the sequencer
  typedef struct packed {
    logic                   decide;
    logic                   start;
    store_entry_e           entry;
    ram_e                   commit_ram;
    logic [POOL_ADDR_W-1:0] commit_addr;
    logic [RAM_DATA_W-1:0]  commit_data;
    logic [1:0]             free_push;
    free_req_t [1:0]        free;
  } store_cmd_t;

  // Write counters, new blocks and commit word seen by the sequencer and access
  typedef struct packed {
    logic                   write;
    logic                   commit;
    logic                   done;
    logic [POS_COUNT_W-1:0] push_count;
    logic [POS_COUNT_W-1:0] rsp_count;
    logic [2:0]             chunk_count;
    logic                   cover_done;
    logic                   alloc_chunk;
    logic [POOL_ADDR_W-1:0] segment_new;
    logic [POOL_ADDR_W-1:0] chunk_new;
    ram_e                   commit_ram;
    logic [POOL_ADDR_W-1:0] commit_addr;
    logic [RAM_DATA_W-1:0]  commit_data;
  } store_state_t;

endpackage
