// Link models, reference model and scoreboard for the core testbench.
package gr_tb_pkg;

  localparam int unsigned MAX_BEAT_BYTES = 64;
  localparam int unsigned VCS = 12;
  localparam int unsigned VCS_PER_CLASS = 3;
  localparam int unsigned CAUSES = 14;
  localparam int unsigned HDR_BYTES = 16;
  localparam int DELIVER = -1;
  localparam int ROUTE_WINDOW = 24;        // beat 0 accepted to route lookup, upper bound
  localparam int SWAP_SLACK = 8;           // swap response to bank flip, upper bound
  localparam int CREDIT_RESERVE = 16;      // reserved cells per VC at either buffer

  // LINE PACING
  // 100 Gb/s at 480 MHz is 26.04 bytes a cycle. Both sides are scaled by 96 to stay in integers.
  localparam int LINE_OVERHEAD_BYTES = 20;  // preamble, delimiter and gap per packet
  localparam int PACE_BYTE_COST = 96;
  localparam int PACE_CYCLE_GAIN = 2500;

  localparam int CAUSE_ERR = 0;
  localparam int CAUSE_OVERRUN = 1;
  localparam int CAUSE_CRC = 2;
  localparam int CAUSE_VC = 3;
  localparam int CAUSE_CLASS = 4;
  localparam int CAUSE_LENGTH = 5;
  localparam int CAUSE_FRAMING = 6;
  localparam int CAUSE_MISS = 7;
  localparam int CAUSE_PHASE = 8;
  localparam int CAUSE_DISABLED = 9;
  localparam int CAUSE_LINK = 10;
  localparam int CAUSE_FENCED = 11;
  localparam int CAUSE_POISON = 12;
  localparam int CAUSE_FLUSH = 13;

  localparam int PORT_ENDPOINT = 0;
  localparam int PORT_LOCAL = 1;
  localparam int PORT_GLOBAL = 2;

  typedef logic [8*MAX_BEAT_BYTES-1:0] beat_t;
  typedef logic [MAX_BEAT_BYTES-1:0] keep_t;
  typedef logic [8*HDR_BYTES-1:0] hdr_t;

  // Header fields as the generator fills them in
  typedef struct packed {
    logic [7:0]  group;
    logic [5:0]  switch_id;
    logic [5:0]  endpoint;
    logic [1:0]  cls;
    logic [1:0]  phase;
    logic [3:0]  vc;
    logic        nonmin;
    logic        ect;
    logic        ce;
    logic [7:0]  inter;
    logic [11:0] length;
  } fields_t;

  function automatic string cause_name(int cause);
    case (cause)
      CAUSE_ERR: return "ERR";
      CAUSE_OVERRUN: return "OVERRUN";
      CAUSE_CRC: return "CRC";
      CAUSE_VC: return "VC";
      CAUSE_CLASS: return "CLASS";
      CAUSE_LENGTH: return "LENGTH";
      CAUSE_FRAMING: return "FRAMING";
      CAUSE_MISS: return "MISS";
      CAUSE_PHASE: return "PHASE";
      CAUSE_DISABLED: return "DISABLED";
      CAUSE_LINK: return "LINK";
      CAUSE_FENCED: return "FENCED";
      CAUSE_POISON: return "POISON";
      CAUSE_FLUSH: return "FLUSH";
      default: return "DELIVER";
    endcase
  endfunction

  // CHECK COUNTING
  class gr_tb_log;
    static int passed = 0;
    static int failed = 0;
    static longint cycle = 0;
    static longint last_progress = 0;

    static function void fail(string message);
      failed++;
      if (failed <= 60) $display("[%0d] FAIL %s", cycle, message);
      if (failed == 60) $display("[%0d] further failures are counted but not printed", cycle);
    endfunction

    static function void check(bit condition, string message);
      if (condition) passed++;
      else fail(message);
    endfunction

    static function void progress();
      last_progress = cycle;
    endfunction
  endclass

  // Seeded xorshift, so both simulators draw the same stimulus
  class gr_tb_rand;
    longint unsigned state;

    function new(longint unsigned seed);
      state = (seed + 64'd1) * 64'h9E37_79B9_7F4A_7C15;
      if (state == 0) state = 64'h1234_5678_9ABC_DEF1;
      void'(next());
      void'(next());
    endfunction

    function int unsigned next();
      state = state ^ (state << 13);
      state = state ^ (state >> 7);
      state = state ^ (state << 17);
      return state[63:32];
    endfunction

    function int unsigned below(int unsigned limit);
      if (limit == 0) return 0;
      return next() % limit;
    endfunction

    function int range(int low, int high);
      return low + int'(below(high - low + 1));
    endfunction

    function bit chance(int percent);
      return below(100) < percent;
    endfunction
  endclass

  // HEADER FIELDS AND CRC
  // Bitwise CRC-16/0x1021, init 0xFFFF, MSB first, no reflection, no final xor.
  function automatic logic [15:0] crc16_bytes(hdr_t head, int count);
    logic [15:0] crc;
    crc = 16'hFFFF;
    for (int i = 0; i < count; i++) begin
      crc = crc ^ {head[8*i+:8], 8'h00};
      for (int b = 0; b < 8; b++) begin
        if (crc[15]) crc = {crc[14:0], 1'b0} ^ 16'h1021;
        else crc = {crc[14:0], 1'b0};
      end
    end
    return crc;
  endfunction

  function automatic logic [15:0] header_crc(hdr_t head);
    return crc16_bytes(head, 14);
  endfunction

  function automatic hdr_t with_crc(hdr_t head);
    hdr_t result;
    logic [15:0] crc;
    result = head;
    crc = header_crc(head);
    result[8*14+:8] = crc[15:8];
    result[8*15+:8] = crc[7:0];
    return result;
  endfunction

  function automatic logic [15:0] stored_crc(hdr_t head);
    return {head[8*14+:8], head[8*15+:8]};
  endfunction

  function automatic int hdr_length(hdr_t head);
    return int'({head[8*6+:4], head[8*5+:8]});
  endfunction

  function automatic int unsigned hdr_tag(hdr_t head);
    return {head[8*10+:8], head[8*9+:8], head[8*8+:8], head[8*7+:8]};
  endfunction

  // PACKET
  class gr_tb_packet;
    int unsigned tag;
    int source;
    int wire_vc;                // tuser vc and the credit it uses
    byte unsigned bytes[];      // as sent on the wire
    bit err_last;
    bit force_overrun;
    string fault;
    int mark;                   // CE expected from the output: 1 set, 0 clear, -1 either
    bit minimal_only;           // sent into a steady idle switch, so UGAL must choose the minimal port
    bit may_vanish;             // a flush, a port reinitialization or a fence may remove it, counted or not
    int target;                 // output the stimulus aimed at, -1 when routed by the tables
    int forced_cause;           // drop cause an injected memory error leaves as the only outcome, -1 none
    bit may_poison;             // delivered, or dropped as POISON after a lost free cell

    // arrival
    int beats_accepted;
    bit complete;
    bit link_cut;
    bit overrun_seen;
    bit overrun_unsure;
    longint t_head;
    longint t_done;
    longint t_offer;            // pushed into the partner queue
    int arrival;
    longint port_enable;        // configuration seen at beat 0
    longint port_type_lo;
    longint port_type_hi;
    int source_type;
    int own_group;
    int own_switch;

    // result
    bit delivered;
    bit lost;
    bit lost_disabled;          // lost while its output port was disabled
    bit ended_err;              // the core ended it with tuser.err
    int out_port;
    int out_version;
    bit out_nonmin;             // the route took a non-minimal path
    bit out_marked;             // the core set CE
    int epoch;
    longint t_first_valid;      // first tx_tvalid of the delivery

    function hdr_t header();
      hdr_t head;
      head = '0;
      for (int i = 0; i < HDR_BYTES && i < bytes.size(); i++) head[8*i+:8] = bytes[i];
      return head;
    endfunction

    function int wire_beats(int beat_bytes);
      return (bytes.size() + beat_bytes - 1) / beat_bytes;
    endfunction

    function string describe();
      return $sformatf("tag %0d src %0d vc %0d len %0d wire %0d fault '%s'", tag, source, wire_vc,
                       hdr_length(header()), bytes.size(), fault);
    endfunction
  endclass

  // One legal outcome of a packet under one table version
  class gr_tb_outcome;
    int cause;
    int port;
    int version;
    bit nonmin;   // non-minimal UGAL path
    hdr_t head;   // expected header with CE as sent
  endclass

  // ROUTE TABLES, ONE BANK
  class gr_tb_tables;
    logic [31:0] group_entry[256];
    logic [31:0] switch_entry[64];
    logic [31:0] endpoint_entry[64];
    logic [31:0] profile[4];
    logic [31:0] quantum[4];
    logic [31:0] ugal_list[256];
    logic [31:0] ugal_count;

    function new();
      foreach (group_entry[i]) group_entry[i] = '0;
      foreach (switch_entry[i]) switch_entry[i] = '0;
      foreach (endpoint_entry[i]) endpoint_entry[i] = '0;
      foreach (profile[i]) profile[i] = '0;
      foreach (quantum[i]) quantum[i] = 32'h0800_0010;
      foreach (ugal_list[i]) ugal_list[i] = '0;
      ugal_count = 32'd1;
    endfunction

    function gr_tb_tables copy();
      gr_tb_tables result;
      result = new();
      result.group_entry = group_entry;
      result.switch_entry = switch_entry;
      result.endpoint_entry = endpoint_entry;
      result.profile = profile;
      result.quantum = quantum;
      result.ugal_list = ugal_list;
      result.ugal_count = ugal_count;
      return result;
    endfunction
  endclass

  // REFERENCE MODEL
  class gr_tb_model;
    int ports;
    int beat_bytes;
    int cell_beats;
    int cell_bytes;
    int max_bytes;

    int own_group;
    int own_switch;
    int port_enable[];
    int port_type[];

    gr_tb_tables shadow;
    gr_tb_tables versions[$];
    longint swap_issue[$];      // swap k creates version k + 1
    longint swap_resp[$];

    gr_tb_outcome outcomes[$];  // filled by evaluate()

    function new(int ports_count, int beat_bytes_count, int cell_beats_count, int max_cells);
      ports = ports_count;
      beat_bytes = beat_bytes_count;
      cell_beats = cell_beats_count;
      cell_bytes = beat_bytes * cell_beats;
      max_bytes = max_cells * cell_bytes;
      port_enable = new[ports];
      port_type = new[ports];
      reset();
    endfunction

    // Register state after rst_n
    function void reset();
      own_group = 0;
      own_switch = 0;
      foreach (port_enable[i]) port_enable[i] = 0;
      foreach (port_type[i]) port_type[i] = 0;
      shadow = new();
      versions.delete();
      versions.push_back(shadow.copy());
      swap_issue.delete();
      swap_resp.delete();
    endfunction

    function int cells_of(int length);
      return (length + cell_bytes - 1) / cell_bytes;
    endfunction

    // Shadow writes and swaps as the host performs them
    function void table_write(int address, logic [31:0] data, logic [3:0] strobe = 4'hF);
      // Registers take byte strobes, table windows take the whole word.
      if (address < 'h1000) begin
        logic [31:0] old;
        old = table_read(address);
        for (int b = 0; b < 4; b++) if (!strobe[b]) data[8*b+:8] = old[8*b+:8];
      end
      if (address >= 'h1000 && address < 'h1400) shadow.group_entry[(address - 'h1000) / 4] = data & 32'h8000_FFFF;
      else if (address >= 'h1400 && address < 'h1500) shadow.switch_entry[(address - 'h1400) / 4] = data & 32'h8000_00FF;
      else if (address >= 'h1500 && address < 'h1600) shadow.endpoint_entry[(address - 'h1500) / 4] = data & 32'h8000_00FF;
      else if (address >= 'h1600 && address < 'h1A00) shadow.ugal_list[(address - 'h1600) / 4] = data & 32'hFF;
      else if (address >= 'h80 && address < 'h90) shadow.profile[(address - 'h80) / 4] = data & 32'hF7;
      else if (address >= 'h90 && address < 'hA0) shadow.quantum[(address - 'h90) / 4] = data & 32'hFFFF_00FF;
      else if (address == 'hC0) shadow.ugal_count = data & 32'h1FF;
    endfunction

    function logic [31:0] table_read(int address);
      if (address >= 'h1000 && address < 'h1400) return shadow.group_entry[(address - 'h1000) / 4];
      if (address >= 'h1400 && address < 'h1500) return shadow.switch_entry[(address - 'h1400) / 4];
      if (address >= 'h1500 && address < 'h1600) return shadow.endpoint_entry[(address - 'h1500) / 4];
      if (address >= 'h1600 && address < 'h1A00) return shadow.ugal_list[(address - 'h1600) / 4];
      if (address >= 'h80 && address < 'h90) return shadow.profile[(address - 'h80) / 4];
      if (address >= 'h90 && address < 'hA0) return shadow.quantum[(address - 'h90) / 4];
      if (address == 'hC0) return shadow.ugal_count;
      return '0;
    endfunction

    function void swap_issued(longint now);
      versions.push_back(shadow.copy());
      swap_issue.push_back(now);
      swap_resp.push_back(-1);
    endfunction

    function void swap_answered(longint now);
      swap_resp[swap_resp.size() - 1] = now;
    endfunction

    // Versions that may have been active when the header reached the route pipeline
    function void version_window(longint t_head, output int first, output int last);
      first = versions.size() - 1;
      last = 0;
      for (int v = 0; v < versions.size(); v++) begin
        longint start_min;
        longint end_max;
        bit open_end;
        start_min = (v == 0) ? 0 : swap_issue[v-1];
        open_end = (v == versions.size() - 1) || (swap_resp[v] < 0);
        end_max = open_end ? 0 : swap_resp[v] + SWAP_SLACK;
        if (start_min <= t_head + ROUTE_WINDOW && (open_end || end_max >= t_head)) begin
          if (v < first) first = v;
          if (v > last) last = v;
        end
      end
    endfunction

    // Causes 0 to 6, found from the bytes and beats the partner sent
    function int header_cause(gr_tb_packet p);
      hdr_t head;
      int length;
      int expect_beats;
      int expect_last;
      int wire_last;
      head = p.header();
      length = hdr_length(head);
      if (p.complete && p.err_last) return CAUSE_ERR;
      if (p.overrun_seen) return CAUSE_OVERRUN;
      if (header_crc(head) != stored_crc(head)) return CAUSE_CRC;
      if (int'(head[8*3+:4]) != p.wire_vc) return CAUSE_VC;
      if (int'(head[8*1+6+:2]) != int'(head[8*3+:4]) / VCS_PER_CLASS) return CAUSE_CLASS;
      if (length < HDR_BYTES || length > max_bytes) return CAUSE_LENGTH;
      if (p.complete) begin
        expect_beats = (length + beat_bytes - 1) / beat_bytes;
        expect_last = ((length - 1) % beat_bytes) + 1;
        wire_last = ((p.bytes.size() - 1) % beat_bytes) + 1;
        if (p.wire_beats(beat_bytes) != expect_beats || wire_last != expect_last) return CAUSE_FRAMING;
      end
      return DELIVER;
    endfunction

    // Route one header under one bank with the configuration latched in the packet
    function void route(gr_tb_packet p, int version);
      gr_tb_tables bank;
      hdr_t head;
      int dst_group, dst_switch, dst_endpoint, cls, phase, inter;
      bit nonmin, use_group;
      logic [31:0] entry;
      logic [31:0] profile;
      int candidates[$];
      int first_outcome;
      bit any_enabled;
      bank = versions[version];
      head = p.header();
      dst_group = head[8*0+:8];
      dst_switch = head[8*1+:6];
      cls = head[8*1+6+:2];
      dst_endpoint = head[8*2+:6];
      phase = head[8*2+6+:2];
      nonmin = head[8*3+4];
      inter = head[8*4+:8];
      profile = bank.profile[cls];

      if (nonmin && inter == p.own_group) nonmin = 0;
      use_group = 0;
      if (nonmin) begin
        entry = bank.group_entry[inter];
        use_group = 1;
      end else if (dst_group != p.own_group) begin
        entry = bank.group_entry[dst_group];
        use_group = 1;
      end else if (dst_switch != p.own_switch) begin
        entry = bank.switch_entry[dst_switch];
      end else begin
        entry = bank.endpoint_entry[dst_endpoint];
      end

      if (!entry[31] || int'(entry[7:0]) >= ports) begin
        add_outcome(CAUSE_MISS, -1, version, '0);
        return;
      end
      if (phase == 3) begin
        add_outcome(CAUSE_PHASE, -1, version, '0);
        return;
      end
      first_outcome = outcomes.size();
      candidates.push_back(int'(entry[7:0]));
      if (use_group && profile[1:0] != 2'd0 && !profile[2] && entry[15:8] != entry[7:0] &&
          int'(entry[15:8]) < ports)
        candidates.push_back(int'(entry[15:8]));
      foreach (candidates[i]) add_port(p, head, version, candidates[i], nonmin, inter, 0);

      // UGAL adds the primary port of every listed group it may draw
      if (profile[1:0] == 2'd2 && !profile[2] && p.source_type == PORT_ENDPOINT && !nonmin &&
          dst_group != p.own_group && !p.minimal_only) begin
        int count;
        bit seen[256];
        count = int'(bank.ugal_count[8:0]);
        if (count == 0) count = 1;
        if (count > 256) count = 256;
        foreach (seen[g]) seen[g] = 0;
        for (int i = 0; i < count; i++) begin
          int group;
          logic [31:0] via;
          group = int'(bank.ugal_list[i][7:0]);
          if (seen[group] || group == p.own_group || group == dst_group) continue;
          seen[group] = 1;
          via = bank.group_entry[group];
          if (!via[31]) continue;
          if (int'(via[7:0]) >= ports) add_outcome(CAUSE_MISS, -1, version, '0);
          else add_port(p, head, version, int'(via[7:0]), 1, group, 1);
        end
      end

      // a disabled candidate is never chosen while another one is enabled
      any_enabled = 0;
      for (int i = first_outcome; i < outcomes.size(); i++) if (outcomes[i].cause != CAUSE_DISABLED) any_enabled = 1;
      if (any_enabled) begin
        for (int i = outcomes.size() - 1; i >= first_outcome; i--)
          if (outcomes[i].cause == CAUSE_DISABLED) outcomes.delete(i);
      end
    endfunction

    function int type_of(gr_tb_packet p, int port);
      return int'((port < 32) ? ((p.port_type_lo >> (2 * port)) & 3) : ((p.port_type_hi >> (2 * (port - 32))) & 3));
    endfunction

    // Outcome of sending one header out of one port
    function void add_port(gr_tb_packet p, hdr_t head, int version, int port, bit nonmin, int inter, bit ugal);
      int kind;
      int cls;
      int phase;
      hdr_t out;
      cls = head[8*1+6+:2];
      phase = head[8*2+6+:2];
      kind = type_of(p, port);
      if (kind == PORT_GLOBAL && phase >= 2) begin
        add_outcome(CAUSE_PHASE, port, version, '0);
      end else if (!p.port_enable[port]) begin
        add_outcome(CAUSE_DISABLED, port, version, '0);
      end else begin
        out = head;
        out[8*3+:4] = 4'(cls * VCS_PER_CLASS + phase);
        if (kind == PORT_GLOBAL) out[8*2+6+:2] = 2'(phase + 1);
        out[8*3+4] = nonmin;
        out[8*4+:8] = 8'(inter);
        add_outcome(DELIVER, port, version, with_crc(out));
        outcomes[outcomes.size() - 1].nonmin = ugal;
      end
    endfunction

    function void add_outcome(int cause, int port, int version, hdr_t head);
      gr_tb_outcome outcome;
      outcome = new();
      outcome.cause = cause;
      outcome.port = port;
      outcome.version = version;
      outcome.nonmin = 0;
      outcome.head = head;
      outcomes.push_back(outcome);
    endfunction

    // Every legal outcome of a packet that reached the core
    function void evaluate(gr_tb_packet p);
      int cause;
      int first;
      int last;
      outcomes.delete();
      cause = header_cause(p);
      if (cause != DELIVER) begin
        add_outcome(cause, -1, -1, '0);
        return;
      end
      version_window(p.t_head, first, last);
      for (int v = first; v <= last; v++) route(p, v);
      if (p.link_cut) begin
        foreach (outcomes[i]) if (outcomes[i].cause == DELIVER) outcomes[i].cause = CAUSE_LINK;
      end
      if (p.overrun_unsure) begin
        // The partner could not tell whether a grant beat the cell in.
        add_outcome(CAUSE_OVERRUN, -1, -1, '0);
      end
      if (p.may_poison) add_outcome(CAUSE_POISON, -1, -1, '0);
      if (p.forced_cause >= 0) begin
        outcomes.delete();
        add_outcome(p.forced_cause, -1, -1, '0);
      end
    endfunction
  endclass

  // DELIVERED PACKET AS SEEN BY A RECEIVER
  class gr_tb_delivery;
    int port;
    int tuser_vc;
    byte unsigned bytes[$];
    longint t_first_valid;
  endclass

  // SCOREBOARD
  class gr_tb_scoreboard;
    gr_tb_model model;
    gr_tb_packet by_tag[int unsigned];
    gr_tb_packet arrived[$];        // at least one beat accepted, this epoch
    int last_arrival[longint];      // (input, output, output vc) -> arrival index
    int arrival_count[];
    int epoch;
    int delivered;
    int lost_count;
    int late_count;                 // deliveries from an earlier epoch
    longint latency_sum;
    int latency_last;
    int latency_max;
    int cut_count;
    bit log_deliveries;
    int cover_swap_window;          // delivered while two table versions gave different routes
    int cover_adaptive_choice;      // delivered with two legal ports
    int cover_alternate;            // delivered on the alternate port
    int cover_nonminimal;           // delivered on a non-minimal UGAL path
    int cover_marked;               // delivered with CE set by the core
    int settled;                    // arrived[0 .. settled - 1] need nothing more

    function new(gr_tb_model m);
      model = m;
      arrival_count = new[m.ports];
      epoch = 0;
      clear();
    endfunction

    // Forget everything in flight, as after rst_n
    function void clear();
      epoch++;
      by_tag.delete();
      arrived.delete();
      settled = 0;
      last_arrival.delete();
      foreach (arrival_count[i]) arrival_count[i] = 0;
      delivered = 0;
      lost_count = 0;
      cut_count = 0;
      latency_sum = 0;
      latency_max = 0;
    endfunction

    function void register(gr_tb_packet p);
      p.epoch = epoch;
      by_tag[p.tag] = p;
    endfunction

    // Beat 0 accepted
    function void head_arrived(gr_tb_packet p, longint now);
      p.t_head = now;
      p.arrival = arrival_count[p.source]++;
      p.own_group = model.own_group;
      p.own_switch = model.own_switch;
      p.source_type = model.port_type[p.source];
      p.port_enable = 0;
      p.port_type_lo = 0;
      p.port_type_hi = 0;
      for (int i = 0; i < model.ports; i++) begin
        if (model.port_enable[i] != 0) p.port_enable[i] = 1'b1;
        if (i < 32) p.port_type_lo |= longint'(model.port_type[i] & 3) << (2 * i);
        else p.port_type_hi |= longint'(model.port_type[i] & 3) << (2 * (i - 32));
      end
      arrived.push_back(p);
    endfunction

    function void link_cut(gr_tb_packet p);
      p.link_cut = 1;
      cut_count++;
      $display("[%0d] link_up fell under %s after %0d beats", gr_tb_log::cycle, p.describe(), p.beats_accepted);
    endfunction

    function void deliver(gr_tb_delivery d, longint now);
      hdr_t head;
      int unsigned tag;
      gr_tb_packet p;
      bit matched;
      int match_index;
      longint key;
      head = '0;
      for (int i = 0; i < HDR_BYTES && i < d.bytes.size(); i++) head[8*i+:8] = d.bytes[i];
      tag = hdr_tag(head);
      if (!by_tag.exists(tag)) begin
        gr_tb_log::fail($sformatf("port %0d delivered a packet with unknown tag %0d (len %0d)",
                                  d.port, tag, d.bytes.size()));
        return;
      end
      p = by_tag[tag];
      if (p.epoch != epoch) begin
        late_count++;
        gr_tb_log::fail($sformatf("port %0d delivered %s, sent before the last reset", d.port, p.describe()));
        return;
      end
      if (p.delivered || p.lost) begin
        gr_tb_log::fail($sformatf("port %0d delivered %s a second time", d.port, p.describe()));
        return;
      end
      if (!p.complete) begin
        gr_tb_log::fail($sformatf("port %0d delivered %s, which never fully arrived", d.port, p.describe()));
        return;
      end
      p.delivered = 1;
      p.t_first_valid = d.t_first_valid;
      delivered++;

      // header against every legal outcome
      model.evaluate(p);
      matched = 0;
      foreach (model.outcomes[i]) begin
        gr_tb_outcome o;
        hdr_t expect_head;
        hdr_t seen_head;
        o = model.outcomes[i];
        if (o.cause != DELIVER || o.port != d.port || matched) continue;
        expect_head = o.head;
        seen_head = head;
        // CE may be set by the output buffer only when ECT is set, and must be where the occupancy is certain
        if (expect_head[8*3+5] && !expect_head[8*3+6] && (p.mark == 1 || (p.mark < 0 && seen_head[8*3+6]))) begin
          expect_head[8*3+6] = 1'b1;
          expect_head = with_crc(expect_head);
        end
        if (seen_head == expect_head) begin
          matched = 1;
          match_index = i;
          p.out_port = d.port;
          p.out_version = o.version;
          p.out_nonmin = o.nonmin;
          if (o.nonmin) cover_nonminimal++;
          if (seen_head[8*3+6] && !p.header()[8*3+6]) begin
            cover_marked++;
            p.out_marked = 1;
          end
        end
      end
      if (matched) begin
        bit versions_differ;
        versions_differ = 0;
        foreach (model.outcomes[i]) begin
          if (model.outcomes[i].version != p.out_version &&
              (model.outcomes[i].cause != DELIVER || model.outcomes[i].port != d.port))
            versions_differ = 1;
        end
        if (versions_differ) cover_swap_window++;
        if (model.outcomes.size() > 1 && !versions_differ) cover_adaptive_choice++;
        if (match_index > 0 && model.outcomes[match_index-1].version == p.out_version) cover_alternate++;
      end
      if (!matched) begin
        string legal;
        legal = "";
        foreach (model.outcomes[i]) begin
          if (model.outcomes[i].cause == DELIVER)
            legal = {legal, $sformatf(" port %0d v%0d hdr %h;", model.outcomes[i].port,
                                      model.outcomes[i].version, model.outcomes[i].head)};
          else
            legal = {legal, $sformatf(" drop %s;", cause_name(model.outcomes[i].cause))};
        end
        gr_tb_log::fail($sformatf("port %0d delivered %s with header %h, CE expected %s, legal:%s", d.port,
                                  p.describe(), head, (p.mark < 0) ? "if ECT" : ((p.mark != 0) ? "set if ECT" : "as sent"),
                                  legal));
        return;
      end
      gr_tb_log::check(d.tuser_vc == int'(head[8*3+:4]),
                       $sformatf("port %0d tuser vc %0d differs from header vc of %s", d.port, d.tuser_vc,
                                 p.describe()));

      // payload
      begin
        int length;
        bit same;
        length = hdr_length(head);
        same = (d.bytes.size() == length) && (p.bytes.size() == length);
        for (int i = HDR_BYTES; same && i < length; i++) same = (d.bytes[i] == p.bytes[i]);
        for (int i = 7; same && i < 14; i++) same = (d.bytes[i] == p.bytes[i]);
        gr_tb_log::check(same, $sformatf("port %0d payload of %s corrupted", d.port, p.describe()));
      end

      // order per (input, output, output vc)
      key = (longint'(p.source) * 256 + d.port) * 16 + int'(head[8*3+:4]);
      if (last_arrival.exists(key)) begin
        gr_tb_log::check(p.arrival > last_arrival[key],
                         $sformatf("port %0d delivered %s (arrival %0d) after arrival %0d of the same flow",
                                   d.port, p.describe(), p.arrival, last_arrival[key]));
      end
      last_arrival[key] = p.arrival;

      // latency from beat 0 accepted to the first tx beat valid
      begin
        int latency;
        latency = int'(d.t_first_valid - p.t_head);
        latency_last = latency;
        latency_sum += latency;
        if (latency > latency_max) latency_max = latency;
      end
      if (log_deliveries) $display("[%0d] delivered %s on port %0d", now, p.describe(), d.port);
    endfunction

    // A packet the receiver discarded because the output link fell under it
    function void lost(int port, int unsigned tag);
      gr_tb_packet p;
      if (!by_tag.exists(tag)) begin
        gr_tb_log::fail($sformatf("port %0d aborted a packet with unknown tag %0d", port, tag));
        return;
      end
      p = by_tag[tag];
      if (p.delivered || p.lost) begin
        gr_tb_log::fail($sformatf("port %0d aborted %s after it was delivered", port, p.describe()));
        return;
      end
      p.lost = 1;
      p.lost_disabled = (model.port_enable[port] == 0);
      lost_count++;
      gr_tb_log::passed++;
    endfunction

    // A packet the core ended with tuser.err, which the MAC discards
    function void ended_err(int port, int unsigned tag);
      gr_tb_packet p;
      if (!by_tag.exists(tag)) begin
        gr_tb_log::fail($sformatf("port %0d ended a packet with unknown tag %0d", port, tag));
        return;
      end
      p = by_tag[tag];
      gr_tb_log::check(!p.delivered && (p.may_vanish || p.ended_err == 0),
                       $sformatf("port %0d ended %s with tuser.err", port, p.describe()));
      p.ended_err = 1;
      if (log_deliveries) $display("[%0d] %s ended with tuser.err on port %0d", gr_tb_log::cycle, p.describe(), port);
    endfunction

    function bit must_arrive(gr_tb_packet p);
      if (p.delivered || p.lost || p.may_vanish) return 0;
      if (!p.complete && !p.link_cut) return 1;
      model.evaluate(p);
      foreach (model.outcomes[k]) if (model.outcomes[k].cause != DELIVER) return 0;
      return 1;
    endfunction

    // Packets whose only legal outcome is delivery and that have not been delivered yet
    function int pending();
      int count;
      count = 0;
      for (int i = settled; i < arrived.size(); i++) count += must_arrive(arrived[i]);
      return count;
    endfunction

    // Same question as pending() != 0, cheap enough to ask every few cycles of a long drain. A delivered
    // or lost packet stays so, which lets the scan start past the settled front of the arrival list.
    function bit any_pending();
      while (settled < arrived.size() && (arrived[settled].delivered || arrived[settled].lost)) settled++;
      for (int i = settled; i < arrived.size(); i++) if (must_arrive(arrived[i])) return 1;
      return 0;
    endfunction

    // Final accounting against the counters read from the core
    function void final_check(int unsigned drop_delta[CAUSES], logic [31:0] irq_status, bit check_irq);
      int minimum[CAUSES];
      int maximum[CAUSES];
      int undelivered;
      int vanishable;
      int missing;
      int unsigned counted;
      foreach (minimum[c]) begin
        minimum[c] = 0;
        maximum[c] = 0;
      end
      undelivered = 0;
      vanishable = 0;
      missing = 0;
      foreach (arrived[i]) begin
        gr_tb_packet p;
        bit causes[CAUSES];
        int distinct;
        int only;
        bit may_deliver;
        p = arrived[i];
        if (p.delivered) begin
          gr_tb_log::passed++;
          continue;
        end
        // The egress counts a packet it ended with err when the output link fell (LINK), and one
        // that a disable of its output ended as FLUSH.
        if (p.lost) begin
          undelivered++;
          if (p.lost_disabled) begin
            minimum[CAUSE_FLUSH]++;
            maximum[CAUSE_FLUSH]++;
          end else begin
            minimum[CAUSE_LINK]++;
            maximum[CAUSE_LINK]++;
          end
          continue;
        end
        model.evaluate(p);
        if (p.may_vanish) begin
          undelivered++;
          vanishable++;
          foreach (maximum[c]) if (c >= CAUSE_DISABLED) maximum[c]++;
          foreach (model.outcomes[k]) if (model.outcomes[k].cause != DELIVER && model.outcomes[k].cause < CAUSE_DISABLED)
            maximum[model.outcomes[k].cause]++;
          continue;
        end
        foreach (causes[c]) causes[c] = 0;
        may_deliver = 0;
        foreach (model.outcomes[k]) begin
          if (model.outcomes[k].cause == DELIVER) may_deliver = 1;
          else causes[model.outcomes[k].cause] = 1;
        end
        distinct = 0;
        only = -1;
        foreach (causes[c]) if (causes[c]) begin
          distinct++;
          only = c;
          maximum[c]++;
        end
        if (distinct == 0) begin
          string ports;
          ports = "";
          foreach (model.outcomes[k]) ports = {ports, $sformatf(" %0d", model.outcomes[k].port)};
          missing++;
          if (missing <= 20)
            gr_tb_log::fail($sformatf("%s was never delivered (beat 0 at %0d, tlast at %0d, arrival %0d, output%s)",
                                      p.describe(), p.t_head, p.t_done, p.arrival, ports));
          continue;
        end
        undelivered++;
        if (distinct == 1) minimum[only]++;
      end
      if (missing > 20) gr_tb_log::fail($sformatf("%0d packets never delivered in all", missing));

      counted = 0;
      for (int c = 0; c < CAUSES; c++) begin
        counted += drop_delta[c];
        gr_tb_log::check(drop_delta[c] >= minimum[c] && drop_delta[c] <= maximum[c],
                         $sformatf("DROP_COUNT[%0d] (%s) is %0d, expected %0d to %0d", c, cause_name(c),
                                   drop_delta[c], minimum[c], maximum[c]));
        if (check_irq)
          gr_tb_log::check(irq_status[c] == (drop_delta[c] != 0),
                           $sformatf("IRQ_STATUS[%0d] (%s) is %0d with %0d drops counted", c,
                                     cause_name(c), irq_status[c], drop_delta[c]));
      end
      gr_tb_log::check(counted <= undelivered && counted + vanishable >= undelivered,
                       $sformatf("%0d drops counted, %0d packets not delivered, %0d of them may go uncounted", counted,
                                 undelivered, vanishable));
    endfunction
  endclass

  `include "gr_tb_partner.svh"
  `include "gr_tb_receiver.svh"

endpackage
