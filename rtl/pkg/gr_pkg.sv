// Grimsby-RTR sizes, header layout and constants shared by every unit.
package gr_pkg;

  // CONFIGURATION
  typedef struct packed {
    int unsigned ports;             // radix
    int unsigned beat_bits;         // datapath width of one beat
    int unsigned cell_beats;        // beats per cell
    int unsigned max_pkt_cells;     // largest packet in cells
    int unsigned ibuf_cells;        // input buffer cells per port
    int unsigned obuf_cells;        // output buffer cells per port
    int unsigned classes;
    int unsigned vcs_per_class;
    int unsigned vc_reserve;        // reserved cells per VC
    int unsigned group_entries;
    int unsigned switch_entries;
    int unsigned endpoint_entries;
    int unsigned max_iter;          // overlapped match engines
    int unsigned ann_depth;         // packets held per VOQ in the scheduler
  } gr_cfg_t;

  localparam gr_cfg_t GR_CFG_FULL = '{
      ports: 64,
      beat_bits: 512,
      cell_beats: 2,
      max_pkt_cells: 16,
      ibuf_cells: 1024,
      obuf_cells: 512,
      classes: 4,
      vcs_per_class: 3,
      vc_reserve: 16,
      group_entries: 256,
      switch_entries: 64,
      endpoint_entries: 64,
      max_iter: 3,
      ann_depth: 3
  };

  localparam gr_cfg_t GR_CFG_LAYOUT = '{
      ports: 8,
      beat_bits: 128,
      cell_beats: 2,
      max_pkt_cells: 16,
      ibuf_cells: 256,
      obuf_cells: 256,
      classes: 4,
      vcs_per_class: 3,
      vc_reserve: 16,
      group_entries: 256,
      switch_entries: 64,
      endpoint_entries: 64,
      max_iter: 3,
      ann_depth: 3
  };

  // Fast random runs: full beat, full buffers, fewer ports.
  localparam gr_cfg_t GR_CFG_R8 = '{
      ports: 8,
      beat_bits: 512,
      cell_beats: 2,
      max_pkt_cells: 16,
      ibuf_cells: 1024,
      obuf_cells: 512,
      classes: 4,
      vcs_per_class: 3,
      vc_reserve: 16,
      group_entries: 256,
      switch_entries: 64,
      endpoint_entries: 64,
      max_iter: 3,
      ann_depth: 3
  };

  localparam gr_cfg_t GR_CFG_R16 = '{
      ports: 16,
      beat_bits: 512,
      cell_beats: 2,
      max_pkt_cells: 16,
      ibuf_cells: 1024,
      obuf_cells: 512,
      classes: 4,
      vcs_per_class: 3,
      vc_reserve: 16,
      group_entries: 256,
      switch_entries: 64,
      endpoint_entries: 64,
      max_iter: 3,
      ann_depth: 3
  };

  // Proofs: radix 4 with two VCs, one per class.
  localparam gr_cfg_t GR_CFG_FORMAL = '{
      ports: 4,
      beat_bits: 128,
      cell_beats: 2,
      max_pkt_cells: 4,
      ibuf_cells: 32,
      obuf_cells: 32,
      classes: 2,
      vcs_per_class: 1,
      vc_reserve: 4,
      group_entries: 256,
      switch_entries: 64,
      endpoint_entries: 64,
      max_iter: 3,
      ann_depth: 3
  };

  // DERIVED SIZES
  function automatic int unsigned gr_clog2(int unsigned value);
    return (value <= 1) ? 1 : $clog2(value);
  endfunction

  function automatic int unsigned gr_vcs(gr_cfg_t cfg);
    return cfg.classes * cfg.vcs_per_class;
  endfunction

  function automatic int unsigned gr_port_w(gr_cfg_t cfg);
    return gr_clog2(cfg.ports);
  endfunction

  function automatic int unsigned gr_voqs(gr_cfg_t cfg);
    return cfg.ports * gr_vcs(cfg);
  endfunction

  function automatic int unsigned gr_voq_w(gr_cfg_t cfg);
    return gr_clog2(gr_voqs(cfg));
  endfunction

  function automatic int unsigned gr_keep_w(gr_cfg_t cfg);
    return cfg.beat_bits / 8;
  endfunction

  function automatic int unsigned gr_cell_bits(gr_cfg_t cfg);
    return cfg.beat_bits * cfg.cell_beats;
  endfunction

  function automatic int unsigned gr_cell_bytes(gr_cfg_t cfg);
    return gr_cell_bits(cfg) / 8;
  endfunction

  function automatic int unsigned gr_max_pkt_bytes(gr_cfg_t cfg);
    return cfg.max_pkt_cells * gr_cell_bytes(cfg);
  endfunction

  function automatic int unsigned gr_cells_w(gr_cfg_t cfg);
    return $clog2(cfg.max_pkt_cells + 1);
  endfunction

  function automatic int unsigned gr_ibuf_addr_w(gr_cfg_t cfg);
    return gr_clog2(cfg.ibuf_cells);
  endfunction

  function automatic int unsigned gr_obuf_addr_w(gr_cfg_t cfg);
    return gr_clog2(cfg.obuf_cells);
  endfunction

  function automatic int unsigned gr_ibuf_count_w(gr_cfg_t cfg);
    return $clog2(cfg.ibuf_cells + 1);
  endfunction

  function automatic int unsigned gr_obuf_count_w(gr_cfg_t cfg);
    return $clog2(cfg.obuf_cells + 1);
  endfunction

  // WIRE FORMAT
  localparam int unsigned GR_VC_W = 4;
  localparam int unsigned GR_CLASS_W = 2;
  localparam int unsigned GR_PHASE_W = 2;
  localparam int unsigned GR_GROUP_W = 8;
  localparam int unsigned GR_SWITCH_W = 6;
  localparam int unsigned GR_ENDPOINT_W = 6;
  localparam int unsigned GR_LEN_W = 12;
  localparam int unsigned GR_HDR_BYTES = 16;
  localparam int unsigned GR_HDR_BITS = GR_HDR_BYTES * 8;
  localparam int unsigned GR_CRC_BYTES = 14;        // bytes covered by the header CRC
  localparam logic [15:0] GR_CRC_POLY = 16'h1021;
  localparam logic [15:0] GR_CRC_INIT = 16'hFFFF;
  localparam int unsigned GR_TUSER_W = 1 + GR_VC_W;  // {err, vc}
  localparam int unsigned GR_CRD_COUNT_W = 5;        // 1 to 16 cells
  localparam int unsigned GR_CRD_MAX = 16;
  localparam int unsigned GR_MAX_HOP_PHASE = 2;
  localparam int unsigned GR_LINE_OVERHEAD = 20;    // bytes charged per packet by pacing
  localparam int unsigned GR_DEPTH_W = 4;           // quantized output depth

  // Parsed routing header. Reserved bits are carried in the beat itself.
  typedef struct packed {
    logic [GR_GROUP_W-1:0]    dst_group;
    logic [GR_SWITCH_W-1:0]   dst_switch;
    logic [GR_ENDPOINT_W-1:0] dst_endpoint;
    logic [GR_CLASS_W-1:0]    cls;
    logic [GR_VC_W-1:0]       vc;
    logic [GR_PHASE_W-1:0]    hop_phase;
    logic                     nonmin;
    logic [GR_GROUP_W-1:0]    inter_group;
    logic [GR_LEN_W-1:0]      length;
    logic                     ect;
    logic                     ce;
    logic [15:0]              crc;
  } gr_hdr_t;

  // Byte positions in beat 0 (byte k is bits 8k+7:8k)
  localparam int unsigned GR_HB_GROUP = 0;
  localparam int unsigned GR_HB_SWITCH = 1;     // [5:0] switch, [7:6] class
  localparam int unsigned GR_HB_ENDPOINT = 2;   // [5:0] endpoint, [7:6] hop phase
  localparam int unsigned GR_HB_FLAGS = 3;      // [3:0] vc, [4] nonmin, [5] ect, [6] ce
  localparam int unsigned GR_HB_INTER = 4;
  localparam int unsigned GR_HB_LEN_LO = 5;
  localparam int unsigned GR_HB_LEN_HI = 6;     // [3:0] length[11:8]
  localparam int unsigned GR_HB_CRC_HI = 14;
  localparam int unsigned GR_HB_CRC_LO = 15;

  function automatic gr_hdr_t gr_hdr_unpack(logic [GR_HDR_BITS-1:0] bytes);
    gr_hdr_t hdr;
    hdr.dst_group    = bytes[8*GR_HB_GROUP+:8];
    hdr.dst_switch   = bytes[8*GR_HB_SWITCH+:6];
    hdr.cls          = bytes[8*GR_HB_SWITCH+6+:2];
    hdr.dst_endpoint = bytes[8*GR_HB_ENDPOINT+:6];
    hdr.hop_phase    = bytes[8*GR_HB_ENDPOINT+6+:2];
    hdr.vc           = bytes[8*GR_HB_FLAGS+:4];
    hdr.nonmin       = bytes[8*GR_HB_FLAGS+4];
    hdr.ect          = bytes[8*GR_HB_FLAGS+5];
    hdr.ce           = bytes[8*GR_HB_FLAGS+6];
    hdr.inter_group  = bytes[8*GR_HB_INTER+:8];
    hdr.length       = {bytes[8*GR_HB_LEN_HI+:4], bytes[8*GR_HB_LEN_LO+:8]};
    hdr.crc          = {bytes[8*GR_HB_CRC_HI+:8], bytes[8*GR_HB_CRC_LO+:8]};
    return hdr;
  endfunction

  // Writes the header fields into a beat-0 image and leaves reserved bits alone.
  function automatic logic [GR_HDR_BITS-1:0] gr_hdr_pack(logic [GR_HDR_BITS-1:0] bytes,
                                                        gr_hdr_t hdr);
    logic [GR_HDR_BITS-1:0] result;
    result                          = bytes;
    result[8*GR_HB_GROUP+:8]        = hdr.dst_group;
    result[8*GR_HB_SWITCH+:6]       = hdr.dst_switch;
    result[8*GR_HB_SWITCH+6+:2]     = hdr.cls;
    result[8*GR_HB_ENDPOINT+:6]     = hdr.dst_endpoint;
    result[8*GR_HB_ENDPOINT+6+:2]   = hdr.hop_phase;
    result[8*GR_HB_FLAGS+:4]        = hdr.vc;
    result[8*GR_HB_FLAGS+4]         = hdr.nonmin;
    result[8*GR_HB_FLAGS+5]         = hdr.ect;
    result[8*GR_HB_FLAGS+6]         = hdr.ce;
    result[8*GR_HB_INTER+:8]        = hdr.inter_group;
    result[8*GR_HB_LEN_LO+:8]       = hdr.length[7:0];
    result[8*GR_HB_LEN_HI+:4]       = hdr.length[11:8];
    result[8*GR_HB_CRC_HI+:8]       = hdr.crc[15:8];
    result[8*GR_HB_CRC_LO+:8]       = hdr.crc[7:0];
    return result;
  endfunction

  // PORT TYPES
  typedef enum logic [1:0] {
    GR_PORT_ENDPOINT = 2'd0,
    GR_PORT_LOCAL    = 2'd1,
    GR_PORT_GLOBAL   = 2'd2
  } gr_port_type_e;

  // ROUTING MODES
  typedef enum logic [1:0] {
    GR_ROUTE_DET      = 2'd0,
    GR_ROUTE_ADAPTIVE = 2'd1,
    GR_ROUTE_UGAL     = 2'd2
  } gr_route_mode_e;

  // DROP CAUSES
  // A dropped packet is counted once, under the lowest-numbered cause that applies.
  typedef enum logic [3:0] {
    GR_DROP_ERR      = 4'd0,   // tuser err on the last beat
    GR_DROP_OVERRUN  = 4'd1,   // cell without credit
    GR_DROP_CRC      = 4'd2,
    GR_DROP_VC       = 4'd3,   // header VC differs from tuser VC
    GR_DROP_CLASS    = 4'd4,   // class differs from VC / vcs_per_class
    GR_DROP_LENGTH   = 4'd5,   // length below 16 or above the largest packet
    GR_DROP_FRAMING  = 4'd6,   // tkeep or tlast disagree with the length
    GR_DROP_MISS     = 4'd7,   // invalid route table entry
    GR_DROP_PHASE    = 4'd8,   // global hop at the last hop phase
    GR_DROP_DISABLED = 4'd9,   // destination port disabled
    GR_DROP_LINK     = 4'd10,  // partial packet when link_up fell
    GR_DROP_FENCED   = 4'd11,  // output VC queue fenced after a pointer error
    GR_DROP_POISON   = 4'd12,  // uncorrectable cell or pointer error
    GR_DROP_FLUSH    = 4'd13   // discarded by a port disable
  } gr_drop_e;

  localparam int unsigned GR_DROP_CAUSES = 14;

  // ROUTE TABLES
  typedef enum logic [1:0] {
    GR_TABLE_GROUP    = 2'd0,
    GR_TABLE_SWITCH   = 2'd1,
    GR_TABLE_ENDPOINT = 2'd2,
    GR_TABLE_UGAL     = 2'd3   // intermediate-group list, entry.primary holds the group
  } gr_table_e;

  localparam int unsigned GR_UGAL_LIST = 256;
  localparam int unsigned GR_UGAL_COUNT_W = 9;     // list length, 1 to 256

  localparam int unsigned GR_TABLE_INDEX_W = 8;
  localparam int unsigned GR_TABLE_PORT_W = 8;  // register field; units use the low port bits

  // Route table entry as held in the tables and written through the registers
  typedef struct packed {
    logic                       valid;
    logic [GR_TABLE_PORT_W-1:0] alternate;  // group table only
    logic [GR_TABLE_PORT_W-1:0] primary;
  } gr_route_entry_t;

  // Per-class profile, shadowed with the route tables
  typedef struct packed {
    logic           ordered;
    gr_route_mode_e mode;
  } gr_class_profile_t;

  // CLASS ARBITRATION AND RATES
  localparam int unsigned GR_BIAS_W = 4;           // UGAL bias, quantized depth units
  localparam int unsigned GR_SCHED_QUANTUM_W = 8;  // scheduler DRR quantum, cells
  localparam int unsigned GR_EGRESS_QUANTUM_W = 16;  // egress DRR quantum, bytes
  localparam int unsigned GR_ECN_W = 10;           // ECN threshold, cells of VC occupancy
  localparam int unsigned GR_IDLE_W = 16;          // credit release idle time, cycles

  typedef enum logic [1:0] {
    GR_PACE_100G = 2'd0,
    GR_PACE_50G  = 2'd1,
    GR_PACE_25G  = 2'd2
  } gr_pace_e;

  // ERRORS AND STATISTICS
  localparam int unsigned GR_SCRUB_W = 16;         // scrub interval, cycles
  localparam int unsigned GR_MEM_KINDS = 2;        // memory kinds per buffer
  localparam int unsigned GR_MEM_CELL = 0;
  localparam int unsigned GR_MEM_PTR = 1;
  localparam int unsigned GR_STAT_ACC_W = 16;      // slice accumulator width

  // Statistics counters per port and class, in register order
  typedef enum logic [3:0] {
    GR_STAT_RX_PKTS  = 4'd0,
    GR_STAT_RX_BYTES = 4'd1,
    GR_STAT_TX_PKTS  = 4'd2,
    GR_STAT_TX_BYTES = 4'd3,
    GR_STAT_RX_DROPS = 4'd4,
    GR_STAT_TX_DROPS = 4'd5,
    GR_STAT_ECN      = 4'd6,
    GR_STAT_STALL    = 4'd7
  } gr_stat_e;

  localparam int unsigned GR_STAT_KINDS = 8;

  // REGISTERS
  localparam int unsigned GR_AXIL_ADDR_W = 16;

  // Dynamic threshold: alpha = 2 ** (code - 3), so codes 0 to 6 give 1/8 to 8
  localparam int unsigned GR_ALPHA_W = 3;
  localparam logic [GR_ALPHA_W-1:0] GR_ALPHA_ONE = 3'd3;

  // PIPELINE TIMING
  localparam int unsigned GR_SLOT_CYCLES = 2;
  localparam int unsigned GR_DEQ_LAT = 5;      // match issue to beat 0 at the crossbar input
  localparam int unsigned GR_XBAR_LAT = 3;     // crossbar input to output register
  localparam int unsigned GR_OBUF_RD_LAT = 3;  // egress read request to beat 0 from the obuf
  localparam int unsigned GR_INIT_CYCLES = 1024;
  localparam int unsigned GR_DRAIN_CYCLES = 64;  // port disable: mask to flush

endpackage
