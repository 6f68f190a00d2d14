// Interface structs between units, declared in the scope that names the configuration.
`ifndef GR_TYPEDEF_SVH
`define GR_TYPEDEF_SVH

// Every type that crosses a unit boundary. Expand once in a module body (or testbench)
// after the configuration parameter is known, then pass the types down as type parameters.
`define GR_TYPEDEF_ALL(CFG) \
  typedef logic [gr_pkg::gr_port_w(CFG)-1:0] port_t; \
  typedef logic [gr_pkg::GR_VC_W-1:0] vc_t; \
  typedef logic [gr_pkg::gr_cells_w(CFG)-1:0] cells_t; \
  typedef logic [gr_pkg::GR_LEN_W-1:0] len_t; \
  typedef logic [gr_pkg::GR_CLASS_W-1:0] cls_t; \
  \
  typedef struct packed { \
    logic [CFG.beat_bits-1:0] data; \
    logic [gr_pkg::gr_keep_w(CFG)-1:0] keep; \
    logic last; \
    logic err; \
    vc_t vc; \
  } beat_t; \
  \
  typedef struct packed { \
    logic valid; \
    vc_t vc; \
    logic [gr_pkg::GR_CRD_COUNT_W-1:0] count; \
  } crd_t; \
  \
  typedef struct packed { \
    logic valid; \
    gr_pkg::gr_hdr_t hdr; \
  } rt_req_t; \
  \
  typedef struct packed { \
    logic valid; \
    logic drop; \
    gr_pkg::gr_drop_e cause; \
    port_t port; \
    vc_t vc; \
    logic nonmin; \
    logic [gr_pkg::GR_GROUP_W-1:0] inter_group; \
  } rt_rsp_t; \
  \
  typedef struct packed { \
    logic valid; \
    logic [gr_pkg::gr_cell_bits(CFG)-1:0] data; \
    vc_t in_vc; \
    logic first; \
    logic last; \
  } ib_cell_t; \
  \
  typedef struct packed { \
    logic valid; \
    logic drop; \
    vc_t in_vc; \
    port_t port; \
    vc_t vc; \
    cells_t cells; \
    len_t bytes; \
    logic nonmin; \
    logic [gr_pkg::GR_GROUP_W-1:0] inter_group; \
  } ib_pkt_t; \
  \
  typedef struct packed { \
    logic valid; \
    port_t port; \
    vc_t vc; \
    cells_t cells; \
  } ann_t; \
  \
  typedef struct packed { \
    logic valid; \
    port_t port; \
    vc_t vc; \
  } deq_t; \
  \
  typedef struct packed { \
    logic first; \
    logic last; \
    cells_t pkt_cells; \
    len_t pkt_bytes; \
    vc_t vc; \
    port_t src; \
    logic nonmin; \
    logic [gr_pkg::GR_GROUP_W-1:0] inter_group; \
    logic mark; \
    logic poison; \
  } cell_sb_t; \
  \
  typedef struct packed { \
    logic valid; \
    logic beat; \
    logic [CFG.beat_bits-1:0] data; \
    cell_sb_t sb; \
  } cell_beat_t; \
  \
  typedef struct packed { \
    logic valid; \
    port_t src; \
  } xb_sel_t; \
  \
  typedef struct packed { \
    logic valid; \
    vc_t vc; \
    cells_t count; \
  } ob_free_t; \
  \
  typedef struct packed { \
    logic valid; \
    cells_t cells; \
    len_t bytes; \
  } ob_head_t; \
  \
  typedef struct packed { \
    logic valid; \
    vc_t vc; \
  } ob_rd_t; \
  \
  typedef struct packed { \
    logic valid; \
    gr_pkg::gr_table_e table_sel; \
    logic [gr_pkg::GR_TABLE_INDEX_W-1:0] index; \
    gr_pkg::gr_route_entry_t entry; \
  } rt_wr_t; \
  \
  typedef struct packed { \
    logic valid; \
    gr_pkg::gr_table_e table_sel; \
    logic [gr_pkg::GR_TABLE_INDEX_W-1:0] index; \
  } rt_rd_t; \
  \
  typedef struct packed { \
    logic valid; \
    gr_pkg::gr_route_entry_t entry; \
  } rt_rd_rsp_t; \
  \
  typedef struct packed { \
    logic valid; \
    gr_pkg::gr_drop_e cause; \
    cls_t cls; \
  } drop_t; \
  \
  typedef struct packed { \
    logic valid; \
    cls_t cls; \
    len_t bytes; \
  } st_pkt_t; \
  \
  typedef struct packed { \
    logic valid; \
    gr_pkg::gr_stat_e kind; \
    cls_t cls; \
    logic [gr_pkg::GR_STAT_ACC_W-1:0] value; \
  } st_upd_t; \
  \
  typedef struct packed { \
    logic [gr_pkg::GR_MEM_KINDS-1:0] corr; \
    logic [gr_pkg::GR_MEM_KINDS-1:0] uncorr; \
  } ecc_evt_t; \
  \
  typedef struct packed { \
    logic valid; \
    port_t port; \
  } fl_cmd_t; \
  \
  typedef struct packed { \
    logic valid; \
    logic write; \
    logic [gr_pkg::GR_AXIL_ADDR_W-1:0] addr; \
    logic [31:0] wdata; \
  } reg_req_t; \
  \
  typedef struct packed { \
    logic valid; \
    logic err; \
    logic [31:0] rdata; \
  } reg_rsp_t; \
  \
  typedef struct packed { \
    logic [CFG.ports-1:0] port_en; \
    logic [CFG.ports-1:0][1:0] port_type; \
    logic [gr_pkg::GR_GROUP_W-1:0] own_group; \
    logic [gr_pkg::GR_SWITCH_W-1:0] own_switch; \
    logic [1:0] iterations; \
    logic [CFG.classes-1:0] class_strict; \
    logic [CFG.classes-1:0][2:0] ibuf_alpha; \
    logic [CFG.classes-1:0][2:0] obuf_alpha; \
    logic [CFG.classes-1:0][gr_pkg::GR_ECN_W-1:0] ecn_threshold; \
    gr_pkg::gr_pace_e [CFG.ports-1:0] port_pace; \
    logic [gr_pkg::GR_IDLE_W-1:0] release_idle; \
    logic [gr_pkg::GR_CRD_COUNT_W-1:0] release_keep; \
    logic scrub_enable; \
    logic [gr_pkg::GR_SCRUB_W-1:0] scrub_interval; \
  } csr_cfg_t; \
  \
  typedef struct packed { \
    gr_pkg::gr_class_profile_t [CFG.classes-1:0] class_profile; \
    logic [CFG.classes-1:0][gr_pkg::GR_BIAS_W-1:0] ugal_bias; \
    logic [CFG.classes-1:0][gr_pkg::GR_SCHED_QUANTUM_W-1:0] sched_quantum; \
    logic [CFG.classes-1:0][gr_pkg::GR_EGRESS_QUANTUM_W-1:0] egress_quantum; \
    logic [gr_pkg::GR_UGAL_COUNT_W-1:0] ugal_count; \
  } csr_shadow_t; \
  \
  typedef struct packed { \
    logic aw_valid; \
    logic [gr_pkg::GR_AXIL_ADDR_W-1:0] aw_addr; \
    logic w_valid; \
    logic [31:0] w_data; \
    logic [3:0] w_strb; \
    logic b_ready; \
    logic ar_valid; \
    logic [gr_pkg::GR_AXIL_ADDR_W-1:0] ar_addr; \
    logic r_ready; \
  } axil_req_t; \
  \
  typedef struct packed { \
    logic aw_ready; \
    logic w_ready; \
    logic b_valid; \
    logic [1:0] b_resp; \
    logic ar_ready; \
    logic r_valid; \
    logic [31:0] r_data; \
    logic [1:0] r_resp; \
  } axil_rsp_t;

`endif
