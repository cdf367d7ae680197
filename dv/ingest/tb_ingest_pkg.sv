// ==========================================================================
// tb_ingest_pkg.sv : reference rules of the ingest testbench
// ==========================================================================

package tb_ingest_pkg;

  // ========================================================================
  // Stimulus
  // ========================================================================

  typedef enum int {
    FaultKeepPartial,
    FaultKeepHole,
    FaultKeepZero,
    FaultKeepShifted,
    FaultDest
  } fault_e;

  typedef struct {
    int     beat;
    fault_e kind;
  } fault_t;

  typedef struct {
    logic [511:0] data;
    logic [63:0]  keep;
    logic         last;
    logic [6:0]   dest;
    logic         cfg_valid;
    logic [19:0]  cfg_addr;
    logic [31:0]  cfg_data;
  } source_beat_t;

  // ========================================================================
  // Reference packet
  // ========================================================================

  // One packet as the interface specification defines it, with the
  // progress of its writes as seen on the AXI port
  typedef struct {
    int           id;
    int           stream;
    int           segment;
    logic [63:0]  sample_time;
    int           number;
    logic [31:0]  packet_number;
    logic [511:0] data[$];
    logic [63:0]  keep[$];
    bit           closed;
    int           length;
    logic [15:0]  csum;
    bit           has_slot;
    logic [39:0]  addr;
    int           aw_beats;
    bit           desc_aw;
    int           w_beats;
    bit           desc_written;
    int           aw_bursts;
    int           b_done;
    bit           failed;
  } ref_packet_t;

  // ========================================================================
  // Rules of the specification
  // ========================================================================

  function automatic logic [63:0] keep_mask(int bytes);
    if (bytes >= 64) return '1;
    return (64'd1 << bytes) - 64'd1;
  endfunction

  function automatic int keep_count(logic [63:0] keep);
    int count = 0;
    for (int i = 0; i < 64; i++) count += int'(keep[i]);
    return count;
  endfunction

  // At least one byte, and no kept byte after a dropped one
  function automatic bit keep_legal(logic [63:0] keep);
    bit seen_gap = 0;
    if (!keep[0]) return 0;
    for (int i = 0; i < 64; i++) begin
      if (!keep[i]) seen_gap = 1;
      else if (seen_gap) return 0;
    end
    return 1;
  endfunction

  // Ones'-complement sum of big-endian words, odd byte padded, not complemented
  function automatic logic [15:0] payload_csum(ref_packet_t packet);
    longint unsigned sum = 0;
    for (int j = 0; j < packet.data.size(); j++) begin
      for (int b = 0; b < 64; b++) begin
        if (packet.keep[j][b]) begin
          if (b % 2 == 0) sum += longint'(packet.data[j][8*b+:8]) << 8;
          else sum += longint'(packet.data[j][8*b+:8]);
        end
      end
    end
    while ((sum >> 16) != 0) sum = (sum & 64'hFFFF) + (sum >> 16);
    return sum[15:0];
  endfunction

  function automatic int payload_length(ref_packet_t packet);
    int length = 0;
    foreach (packet.keep[j]) length += keep_count(packet.keep[j]);
    return length;
  endfunction

  // Descriptor beat, little-endian fields, every other byte zero
  function automatic logic [511:0] descriptor_beat(ref_packet_t packet);
    logic [511:0] beat = '0;
    logic [ 15:0] length = 16'(packet.length);
    logic [ 31:0] number = packet.packet_number;
    for (int b = 0; b < 8; b++) beat[8*b+:8] = packet.sample_time[8*b+:8];
    beat[8*8+:8]  = length[7:0];
    beat[8*9+:8]  = length[15:8];
    beat[8*10+:8] = packet.csum[7:0];
    beat[8*11+:8] = packet.csum[15:8];
    for (int b = 0; b < 4; b++) beat[8*(12+b)+:8] = number[8*b+:8];
    beat[8*16+:8] = 8'(packet.stream);
    beat[8*17+:8] = 8'h00;
    return beat;
  endfunction

  function automatic logic [511:0] random_beat();
    logic [511:0] beat;
    for (int i = 0; i < 16; i++) beat[32*i+:32] = $urandom;
    return beat;
  endfunction

endpackage
