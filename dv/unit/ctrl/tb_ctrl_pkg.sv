// =============================================================================
// tb_ctrl_pkg.sv : register header access for the control testbenches
// =============================================================================

package tb_ctrl_pkg;

  // Values of the software header, by macro name without its prefix
  import "DPI-C" function int tsy_regs_lookup(
    input  string       name,
    input  int          index,
    output int unsigned value
  );

  int unsigned header_missing = 0;

  function automatic int unsigned hdr(string name, int index = 0);
    int unsigned value;
    if (tsy_regs_lookup(name, index, value) == 0) begin
      $error("register header has no value %s", name);
      header_missing++;
    end
    return value;
  endfunction

  // Fields by their mask, whose lowest set bit is the shift
  function automatic int unsigned mask_shift(int unsigned mask);
    for (int i = 0; i < 32; i++) begin
      if (mask[i]) begin
        return i;
      end
    end
    return 0;
  endfunction

  function automatic int unsigned mget(int unsigned word, int unsigned mask);
    return (word & mask) >> mask_shift(mask);
  endfunction

  function automatic int unsigned mput(int unsigned word, int unsigned mask, int unsigned value);
    return (word & ~mask) | ((value << mask_shift(mask)) & mask);
  endfunction

  function automatic int unsigned strobe_bytes(int unsigned strobe);
    int unsigned mask;
    mask = 0;
    for (int i = 0; i < 4; i++) begin
      if (strobe[i]) begin
        mask |= 32'hFF << (8 * i);
      end
    end
    return mask;
  endfunction

endpackage
