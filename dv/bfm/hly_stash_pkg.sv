// ============================================================================
// hly_stash_pkg.sv : stash bursts, faults and CRC for the stash BFM
// ============================================================================

package hly_stash_pkg;

  localparam int unsigned BEAT_BYTES = 64;
  localparam int unsigned MAX_LENGTH = 4096;

  // Faults a burst may carry
  typedef enum int {
    STASH_OK,
    STASH_TRUNC,
    STASH_OVERLONG,
    STASH_CRC,
    STASH_PARTIAL,
    STASH_RESERVED,
    STASH_BAD_LENGTH
  } stash_fault_e;

  // Classes and drop reasons of the record
  localparam int CLS_GOOD = 0;
  localparam int CLS_GAP = 1;
  localparam int CLS_LATE = 2;
  localparam int CLS_DUP = 3;
  localparam int CLS_CORRUPT = 4;

  localparam int WHY_NONE = 0;
  localparam int WHY_HEADER = 1;
  localparam int WHY_PARTIAL = 2;
  localparam int WHY_TRUNC = 3;
  localparam int WHY_OVERLONG = 4;
  localparam int WHY_CRC = 5;
  localparam int WHY_LATE = 6;
  localparam int WHY_DUP = 7;
  localparam int WHY_NO_RING = 8;
  localparam int WHY_NO_WIN = 9;
  localparam int WHY_FULL = 10;

  // ==========================================================================
  // CRC-32 (IEEE 802.3, reflected), table by table
  // ==========================================================================

  bit [31:0] crc_table[256];
  bit crc_ready = 1'b0;

  function automatic void crc_init();
    bit [31:0] value;
    for (int n = 0; n < 256; n++) begin
      value = 32'(n);
      for (int bit_index = 0; bit_index < 8; bit_index++) begin
        value = value[0] ? (value >> 1) ^ 32'hEDB8_8320 : value >> 1;
      end
      crc_table[n] = value;
    end
    crc_ready = 1'b1;
  endfunction

  function automatic bit [31:0] crc_beats(bit [511:0] beats[$], int count);
    bit [31:0] crc;
    if (!crc_ready) crc_init();
    crc = '1;
    for (int beat = 0; beat < count && beat < beats.size(); beat++) begin
      for (int lane = 0; lane < BEAT_BYTES; lane++) begin
        crc = (crc >> 8) ^ crc_table[crc[7:0]^beats[beat][8*lane+:8]];
      end
    end
    return ~crc;
  endfunction

  // ==========================================================================
  // Burst
  // ==========================================================================

  class hly_stash_burst;
    bit           [ 31:0] seq;
    bit           [ 63:0] timestamp;
    bit           [ 31:0] crc;
    bit           [ 12:0] length;
    bit           [  2:0] channel;
    bit           [ 15:0] reserved;
    stash_fault_e         fault;

    // Beats as they will be sent, TLAST on the last of them
    bit           [511:0] data        [$];
    bit           [ 63:0] keep        [$];
    int                   idle_before;

    // Progress and results
    bit                   model_on;
    longint               t_first;
    longint               t_last;
    int                   index;
    bit                   done;

    function new();
      fault       = STASH_OK;
      idle_before = 0;
      model_on    = 1'b1;
      t_first     = -1;
      t_last      = -1;
      index       = -1;
      done        = 1'b0;
    endfunction

    function automatic bit [159:0] user();
      return {reserved, channel, length, crc, timestamp, seq};
    endfunction

    function automatic hly_stash_burst copy();
      hly_stash_burst twin;
      twin             = new();
      twin.seq         = seq;
      twin.timestamp   = timestamp;
      twin.crc         = crc;
      twin.length      = length;
      twin.channel     = channel;
      twin.reserved    = reserved;
      twin.fault       = fault;
      twin.data        = data;
      twin.keep        = keep;
      twin.idle_before = idle_before;
      twin.model_on    = model_on;
      return twin;
    endfunction

    function automatic string describe();
      return $sformatf(
          "burst ch %0d seq %0d length %0d beats %0d fault %s",
          channel,
          seq,
          length,
          data.size(),
          fault.name()
      );
    endfunction
  endclass

  // A good burst of `bytes` of random payload
  function automatic hly_stash_burst make_stash_burst(int channel, bit [31:0] seq, int bytes);
    hly_stash_burst burst;
    bit [511:0] beat;
    burst           = new();
    burst.channel   = 3'(channel);
    burst.seq       = seq;
    burst.length    = 13'(bytes);
    burst.timestamp = {$urandom, $urandom};
    for (int index = 0; index < bytes / BEAT_BYTES; index++) begin
      for (int word = 0; word < 16; word++) beat[32*word+:32] = $urandom;
      burst.data.push_back(beat);
      burst.keep.push_back('1);
    end
    burst.crc = crc_beats(burst.data, burst.data.size());
    return burst;
  endfunction

  // Give a good burst one fault. Truncated bursts keep the CRC of the whole
  // payload, so only the truncation is wrong.
  function automatic void add_stash_fault(hly_stash_burst burst, stash_fault_e fault);
    bit [511:0] beat;
    int beats;
    burst.fault = fault;
    beats = burst.data.size();
    case (fault)
      STASH_TRUNC: begin
        repeat ((beats > 1) ? 1 + ($urandom % (beats - 1)) : 0) begin
          void'(burst.data.pop_back());
          void'(burst.keep.pop_back());
        end
        if (beats == 1) burst.length = 13'(2 * BEAT_BYTES);
      end
      STASH_OVERLONG: begin
        repeat (1 + $urandom % 3) begin
          for (int word = 0; word < 16; word++) beat[32*word+:32] = $urandom;
          burst.data.push_back(beat);
          burst.keep.push_back('1);
        end
      end
      STASH_CRC: begin
        // Draw the bit first, because Verilator evaluates the index of a
        // compound assignment twice and can leave the CRC unchanged.
        int flip;
        flip = $urandom % 32;
        burst.crc[flip] = !burst.crc[flip];
      end
      STASH_PARTIAL: begin
        int which;
        which = $urandom % beats;
        burst.keep[which][$urandom%64] = 1'b0;
      end
      STASH_RESERVED: burst.reserved[$urandom%16] = 1'b1;
      STASH_BAD_LENGTH: begin
        case ($urandom % 3)
          0: burst.length = burst.length + 13'(1 + $urandom % 63);
          1: burst.length = 13'd0;
          default: burst.length = 13'(MAX_LENGTH + BEAT_BYTES);
        endcase
      end
      default: ;
    endcase
  endfunction

endpackage
