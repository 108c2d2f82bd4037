// ============================================================================
// gsw_buf_tb_pkg.sv : shared buffer testbench records and model
// ============================================================================

package gsw_buf_tb_pkg;

  import gsw_pkg::*;
  import gsw_core_pkg::*;

  // --------------------------------------------------------------------------
  // Limits of the testbench
  // --------------------------------------------------------------------------
  localparam int MAX_TLPS = 131072;
  localparam int NO_TLP   = -1;

  // --------------------------------------------------------------------------
  // One TLP as driven and as seen back
  // --------------------------------------------------------------------------
  typedef struct {
    int          src;
    int          engine;
    tlp_desc_t   desc;
    int          cells;
    int          stop_at;
    int          desc_at;
    int          end_lag;
    end_status_e status;
    bit          drop;
    bit          use_free;

    int          driven;
    int          last_cell_cycle;
    int          end_cycle;
    bit          desc_sent;
    bit          end_sent;
    bit          enq_seen;
    bit          fin_seen;
    int          fin_idx;
    bit          hdr_done;
    bit          body_done;
    bit          released;
    int          idx;
    int          next_cell;
    int          next_link;
    int          reads_pending;
    int          ready_cycle;
    logic [MAX_TLP_CELLS-1:0]                  addr_known;
    logic [MAX_TLP_CELLS-1:0][CELL_ADDR_W-1:0] addr;
  } tlp_rec_t;

  // Outstanding read, due BUF_RD_LATENCY cycles after its grant
  typedef struct {
    int due;
    int id;
    int item;
  } read_tag_t;

  // --------------------------------------------------------------------------
  // Credit helpers
  // --------------------------------------------------------------------------
  function automatic int total_hdr_credits();
    int sum = 0;
    for (int v = 0; v < NUM_VCS; v++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        sum += INIT_HDR_CREDITS[v][c];
      end
    end
    return sum;
  endfunction

  function automatic bit data_infinite(int vc, int cls);
    return INIT_DATA_CREDITS[vc][cls] == 0;
  endfunction

  function automatic bit credited(end_status_e status);
    return status == END_GOOD || status == END_MALFORMED;
  endfunction

  function automatic int cells_of(tlp_desc_t desc);
    if (desc.pay_dw == 0 || desc.inline_data) begin
      return 0;
    end
    return (int'(desc.pay_dw) + LANES - 1) / LANES;
  endfunction

  // --------------------------------------------------------------------------
  // Payload contents
  // --------------------------------------------------------------------------
  function automatic dword_t mix32(int unsigned x);
    x = x ^ (x >> 16);
    x = x * 32'h7feb352d;
    x = x ^ (x >> 15);
    x = x * 32'h846ca68b;
    x = x ^ (x >> 16);
    return x;
  endfunction

  // Lanes past the payload carry different values, so a read that returns
  // them in place of payload is caught, while the lanes are never compared.
  function automatic beat_data_t cell_data(int id, int cell_num, int pay_dw);
    beat_data_t data;
    for (int lane = 0; lane < LANES; lane++) begin
      int dw = cell_num * LANES + lane;
      if (dw < pay_dw) begin
        data[lane] = mix32(unsigned'(id) * 32'd977 + unsigned'(dw) + 32'h1234_5678);
      end else begin
        data[lane] = mix32(unsigned'(id) * 32'd31 + unsigned'(dw) + 32'h9e37_79b9);
      end
    end
    return data;
  endfunction

  function automatic int lanes_in_cell(int cell_num, int pay_dw);
    int rest = pay_dw - cell_num * LANES;
    return (rest > LANES) ? LANES : rest;
  endfunction

  function automatic int bad_lanes(beat_data_t got, int id, int cell_num, int pay_dw);
    beat_data_t want = cell_data(id, cell_num, pay_dw);
    int         count = 0;
    for (int lane = 0; lane < lanes_in_cell(cell_num, pay_dw); lane++) begin
      if (got[lane] !== want[lane]) begin
        count++;
      end
    end
    return count;
  endfunction

endpackage
