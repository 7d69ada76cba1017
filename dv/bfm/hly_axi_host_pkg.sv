// ============================================================================
// hly_axi_host_pkg.sv : host transactions and random burst generation
// ============================================================================

package hly_axi_host_pkg;

  localparam int unsigned ADDR_W = 40;
  localparam int unsigned DATA_W = 256;
  localparam int unsigned STRB_W = DATA_W / 8;
  localparam int unsigned BUS_SIZE = 5;
  localparam int unsigned PAGE = 4096;

  localparam logic [1:0] BURST_FIXED = 2'd0;
  localparam logic [1:0] BURST_INCR = 2'd1;
  localparam logic [1:0] BURST_WRAP = 2'd2;

  typedef logic [ADDR_W-1:0] addr_t;

  // Share of FIXED bursts in random_burst, in percent
  int unsigned fixed_percent = 15;

  // Faults a generated burst may carry
  typedef enum int {
    FAULT_NONE,
    FAULT_WRAP_LEN,
    FAULT_WRAP_ALIGN,
    FAULT_CROSS_4K,
    FAULT_SIZE,
    FAULT_BURST_TYPE,
    FAULT_WLAST_EARLY,
    FAULT_WLAST_LATE
  } fault_e;

  // ==========================================================================
  // Transaction
  // ==========================================================================

  class hly_axi_txn;
    bit                  write;
    bit     [       5:0] id;
    addr_t               addr;
    bit     [       7:0] len;
    bit     [       2:0] size;
    bit     [       1:0] burst;
    bit                  lock;
    bit     [       1:0] user;
    fault_e              fault;

    // W beats as they will be sent, and the beat that carries WLAST
    bit     [DATA_W-1:0] wdata      [$];
    bit     [STRB_W-1:0] wstrb      [$];
    int                  wlast_beat;
    int                  w_delay;

    // Progress and results
    longint              handle;
    bit                  model_on;
    longint              t_addr;
    longint              t_first;
    longint              t_done;
    int                  w_sent;
    int                  beats_seen;
    bit     [       1:0] resp       [$];
    bit     [DATA_W-1:0] rdata      [$];
    bit                  done;

    function new();
      fault      = FAULT_NONE;
      wlast_beat = 0;
      w_delay    = 0;
      model_on   = 1'b1;
      done       = 1'b0;
    endfunction

    function automatic string describe();
      return $sformatf(
          "%s id %0d addr 0x%010h len %0d size %0d burst %0d",
          write ? "write" : "read",
          id,
          addr,
          len,
          size,
          burst
      );
    endfunction
  endclass

  // ==========================================================================
  // Burst arithmetic
  // ==========================================================================

  function automatic addr_t beat_addr(addr_t addr, bit [7:0] len, bit [2:0] size, bit [1:0] burst,
                                      int beat);
    addr_t nbytes;
    addr_t aligned;
    addr_t total;
    addr_t wrap_base;
    nbytes  = addr_t'(1) << size;
    aligned = addr & ~(nbytes - 1);
    if (burst == BURST_FIXED) return addr;
    if (burst == BURST_WRAP) begin
      total     = nbytes * (addr_t'(len) + 1);
      wrap_base = addr & ~(total - 1);
      return wrap_base + ((aligned + nbytes * addr_t'(beat) - wrap_base) & (total - 1));
    end
    return (beat == 0) ? addr : aligned + nbytes * addr_t'(beat);
  endfunction

  // Byte lanes that a beat may carry
  function automatic bit [STRB_W-1:0] beat_lanes(addr_t addr, bit [2:0] size);
    bit [STRB_W-1:0] lanes;
    addr_t nbytes;
    addr_t aligned;
    nbytes  = addr_t'(1) << size;
    aligned = addr & ~(nbytes - 1);
    lanes   = '0;
    for (addr_t a = addr; a < aligned + nbytes; a++) lanes[a[BUS_SIZE-1:0]] = 1'b1;
    return lanes;
  endfunction

  function automatic int unsigned pick(int unsigned lo, int unsigned hi);
    return lo + ($urandom % (hi - lo + 1));
  endfunction

  // ==========================================================================
  // Random bursts
  // ==========================================================================

  // A legal burst with every byte in [lo, hi], or one with the given fault.
  // The range holds whole 4 KiB pages, or is a smaller power of two aligned to
  // its size.
  function automatic hly_axi_txn random_burst(bit write, addr_t lo, addr_t hi, fault_e fault);
    hly_axi_txn txn;
    int unsigned roll;
    int unsigned span;
    addr_t page;
    addr_t offset;
    addr_t pages;
    int unsigned room;

    txn = new();
    txn.write = write;
    txn.fault = fault;
    txn.id = 6'(pick(0, 7));
    txn.user = 2'(pick(0, 3));

    // Type, size and length
    roll = pick(0, 99);
    txn.burst = (roll < fixed_percent) ? BURST_FIXED :
        (roll < fixed_percent + (100 - fixed_percent) * 7 / 10) ? BURST_INCR : BURST_WRAP;
    txn.size = (pick(0, 99) < 55) ? 3'(BUS_SIZE) : 3'(pick(0, BUS_SIZE));
    case (txn.burst)
      BURST_FIXED: txn.len = 8'(pick(0, 7));
      BURST_WRAP:  txn.len = 8'((2 << pick(0, 3)) - 1);
      default: begin
        roll    = pick(0, 99);
        txn.len = (roll < 70) ? 8'(pick(0, 3)) : (roll < 95) ? 8'(pick(4, 15)) : 8'(pick(16, 127));
      end
    endcase

    // Page of the range, or the whole range when it is smaller
    if (hi - lo + 1 < PAGE) begin
      room = int'(hi - lo + 1);
      page = lo;
    end else begin
      room  = PAGE;
      pages = ((hi - lo + 1) / PAGE);
      page  = (lo & ~addr_t'(PAGE - 1)) + addr_t'(PAGE) * addr_t'(pick(0, int'(pages) - 1));
    end

    // Length that fits the room
    span = (int'(txn.len) + 1) << txn.size;
    if (txn.burst == BURST_INCR && span > room) txn.len = 8'((room >> txn.size) - 1);
    while (txn.burst == BURST_WRAP && ((int'(txn.len) + 1) << txn.size) > room) begin
      if (txn.len > 1) txn.len = 8'((int'(txn.len) + 1) / 2 - 1);
      else txn.size = txn.size - 1;
    end
    span   = (txn.burst == BURST_FIXED) ? (1 << txn.size) : (int'(txn.len) + 1) << txn.size;

    // Address inside the room
    offset = addr_t'(pick(0, room - span)) & ~((addr_t'(1) << txn.size) - 1);
    if (txn.burst == BURST_WRAP) begin
      offset = addr_t'(pick(0, room - 1)) & ~((addr_t'(1) << txn.size) - 1);
    end else if (pick(0, 99) < 20) begin
      offset = offset + addr_t'(pick(0, (1 << txn.size) - 1));
    end
    txn.addr = page + offset;
    txn.lock = (fault == FAULT_NONE) && (pick(0, 99) < 5);

    // Faults
    case (fault)
      FAULT_WRAP_LEN: begin
        txn.burst = BURST_WRAP;
        txn.len   = 8'(pick(0, 1) ? 2 : 4 + 2 * pick(0, 5));
        txn.addr  = page + (addr_t'(pick(0, 63)) << txn.size);
      end
      FAULT_WRAP_ALIGN: begin
        txn.burst = BURST_WRAP;
        txn.size  = 3'(pick(1, BUS_SIZE));
        txn.len   = 8'(1);
        txn.addr  = page + (addr_t'(pick(0, 63)) << txn.size) + 1;
      end
      FAULT_CROSS_4K: begin
        txn.burst = BURST_INCR;
        txn.size  = 3'(BUS_SIZE);
        txn.len   = 8'(pick(1, 7));
        txn.addr  = page + PAGE - 32;
      end
      FAULT_BURST_TYPE: begin
        txn.burst = 2'd3;
        txn.len   = 8'(pick(0, 3));
        txn.addr  = page;
      end
      FAULT_SIZE: begin
        txn.size = 3'(pick(BUS_SIZE + 1, 7));
        txn.len  = 8'(pick(0, 1));
        txn.addr = page;
        if (txn.burst == BURST_WRAP) txn.len = 8'd1;
      end
      default: ;
    endcase

    // Write data and strobes
    if (write) begin
      int beats;
      txn.wlast_beat = txn.len;
      if (fault == FAULT_WLAST_EARLY && txn.len > 0) txn.wlast_beat = pick(0, txn.len - 1);
      if (fault == FAULT_WLAST_LATE) txn.wlast_beat = txn.len + pick(1, 3);
      beats = txn.wlast_beat + 1;
      for (int beat = 0; beat < beats; beat++) begin
        bit [DATA_W-1:0] data;
        bit [STRB_W-1:0] lanes;
        for (int word = 0; word < DATA_W / 32; word++) data[32*word+:32] = $urandom;
        lanes = (txn.size <= BUS_SIZE) ?
            beat_lanes(beat_addr(txn.addr, txn.len, txn.size, txn.burst, beat), txn.size) : '1;
        if (pick(0, 99) < 25) lanes &= STRB_W'($urandom);
        txn.wdata.push_back(data);
        txn.wstrb.push_back(lanes);
      end
    end
    return txn;
  endfunction

  // A legal burst with explicit fields and data of one value per beat
  function automatic hly_axi_txn make_burst(bit write, addr_t addr, bit [7:0] len, bit [2:0] size,
                                            bit [1:0] burst, bit [5:0] id);
    hly_axi_txn txn;
    txn            = new();
    txn.write      = write;
    txn.addr       = addr;
    txn.len        = len;
    txn.size       = size;
    txn.burst      = burst;
    txn.id         = id;
    txn.wlast_beat = len;
    if (write) begin
      for (int beat = 0; beat <= len; beat++) begin
        bit [DATA_W-1:0] data;
        for (int word = 0; word < DATA_W / 32; word++) data[32*word+:32] = $urandom;
        txn.wdata.push_back(data);
        txn.wstrb.push_back(beat_lanes(beat_addr(addr, len, size, burst, beat), size));
      end
    end
    return txn;
  endfunction

endpackage
