// Reference model, home, CPU observer and traffic of the top-level testbench.
package mkc_tb_pkg;
  import mkc_fabric_pkg::*;
  import mkc_pkg::*;

  typedef logic [LINE_BITS-1:0] line_data_t;
  typedef logic [LINE_BYTES-1:0] line_mask_t;
  typedef logic [CHUNKS-1:0] line_poison_t;
  typedef logic [LINE_BITS-1:0] beat_data_t;  // widest row, narrower builds use the low bits
  typedef logic [LINE_BYTES-1:0] beat_strb_t;
  typedef logic [CHUNKS-1:0] beat_poison_t;

  // REPORTING
  longint mkc_tb_cycle;
  int mkc_tb_errors;
  string mkc_tb_first_error = "";
  int mkc_tb_error_limit = 20;

  function automatic string first_line(string text);
    for (int position = 0; position < text.len(); position++) begin
      if (text[position] == "\n") return text.substr(0, position - 1);
    end
    return text;
  endfunction

  function automatic void mkc_tb_error(string message);
    mkc_tb_errors++;
    if (mkc_tb_first_error == "") mkc_tb_first_error = first_line(message);
    if (mkc_tb_errors <= mkc_tb_error_limit) begin
      $display("ERROR: cycle %0d: %s", mkc_tb_cycle, message);
    end
  endfunction

  function automatic void mkc_tb_note(string message);
    $display("NOTE: cycle %0d: %s", mkc_tb_cycle, message);
  endfunction

  // HELPERS
  function automatic int mkc_tb_range(int low, int high);
    if (high <= low) return low;
    return low + int'($urandom_range(high - low));
  endfunction

  function automatic bit mkc_tb_chance(int permille);
    if (permille <= 0) return 0;
    return $urandom_range(999) < permille;
  endfunction

  function automatic bit mkc_tb_percent(int percent);
    if (percent <= 0) return 0;
    return $urandom_range(99) < percent;
  endfunction

  // Slice of a line: the fourteen 3-bit groups of the 42-bit line address XORed, then masked.
  function automatic int mkc_tb_slice(longint line_addr, int num_slices);
    int fold = 0;
    for (int group = 0; group < 14; group++) fold ^= int'((line_addr >> (3 * group)) & 7);
    return fold & (num_slices - 1);
  endfunction

  function automatic line_data_t mkc_tb_random_line();
    line_data_t data;
    for (int word = 0; word < LINE_BITS / 32; word++) data[word*32+:32] = $urandom();
    return data;
  endfunction

  function automatic bit mkc_tb_masked_equal(line_data_t left, line_data_t right, line_mask_t mask);
    for (int byte_index = 0; byte_index < LINE_BYTES; byte_index++) begin
      if (mask[byte_index] && left[byte_index*8+:8] !== right[byte_index*8+:8]) return 0;
    end
    return 1;
  endfunction

  function automatic line_mask_t mkc_tb_row_mask(int row, int row_bytes);
    line_mask_t mask = '0;
    for (int lane = 0; lane < row_bytes; lane++) mask[row*row_bytes+lane] = 1'b1;
    return mask;
  endfunction

  `include "mkc_tb_config.svh"
  `include "mkc_tb_items.svh"
  `include "mkc_tb_memory.svh"
  `include "mkc_tb_ref_model.svh"
  `include "mkc_tb_home.svh"
  `include "mkc_tb_observer.svh"
  `include "mkc_tb_traffic.svh"

endpackage
