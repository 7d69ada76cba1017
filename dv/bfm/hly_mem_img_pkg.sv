// ============================================================================
// hly_mem_img_pkg.sv : sparse byte memory image shared by memory BFMs
// ============================================================================

package hly_mem_img_pkg;

  typedef logic [39:0] mem_addr_t;

  // Written bytes only. A byte never written reads its fill value.
  logic [7:0] image[mem_addr_t];

  // Fill value of an unwritten byte: the top byte of addr * 0x9E3779B97F4A7C15
  // (64-bit product), so that every line and lane differs and a wrong address
  // shows as wrong data. Any independent reference must use the same rule.
  function automatic logic [7:0] mem_fill_byte(mem_addr_t addr);
    logic [63:0] product;
    product = {24'd0, addr} * 64'h9E37_79B9_7F4A_7C15;
    return product[63:56];
  endfunction

  function automatic logic [7:0] mem_read_byte(mem_addr_t addr);
    if (image.exists(addr)) begin
      return image[addr];
    end
    return mem_fill_byte(addr);
  endfunction

  function automatic void mem_write_byte(mem_addr_t addr, logic [7:0] val);
    image[addr] = val;
  endfunction

  function automatic bit mem_is_written(mem_addr_t addr);
    return image.exists(addr);
  endfunction

  // Line helpers (addr is rounded down to its 64-byte line)
  function automatic logic [511:0] mem_read_line(mem_addr_t addr);
    logic [511:0] line;
    for (int lane = 0; lane < 64; lane++) begin
      line[8*lane+:8] = mem_read_byte({addr[39:6], 6'd0} + mem_addr_t'(lane));
    end
    return line;
  endfunction

  function automatic void mem_write_line(mem_addr_t addr, logic [511:0] data, logic [63:0] mask);
    for (int lane = 0; lane < 64; lane++) begin
      if (mask[lane]) begin
        mem_write_byte({addr[39:6], 6'd0} + mem_addr_t'(lane), data[8*lane+:8]);
      end
    end
  endfunction

  function automatic void mem_clear();
    image.delete();
  endfunction

endpackage
