// ============================================================================
// gsw_tlp_pkg.sv : TLP header fields and codes
// ============================================================================

package gsw_tlp_pkg;

  import gsw_pkg::*;

  // --------------------------------------------------------------------------
  // Fmt and Type
  // --------------------------------------------------------------------------
  localparam logic [2:0] FMT_3DW_NODATA = 3'b000;
  localparam logic [2:0] FMT_4DW_NODATA = 3'b001;
  localparam logic [2:0] FMT_3DW_DATA   = 3'b010;
  localparam logic [2:0] FMT_4DW_DATA   = 3'b011;
  localparam logic [2:0] FMT_PREFIX     = 3'b100;

  localparam logic [4:0] TYPE_MEM      = 5'b00000;
  localparam logic [4:0] TYPE_MEM_LK   = 5'b00001;
  localparam logic [4:0] TYPE_IO       = 5'b00010;
  localparam logic [4:0] TYPE_CFG0     = 5'b00100;
  localparam logic [4:0] TYPE_CFG1     = 5'b00101;
  localparam logic [4:0] TYPE_CPL      = 5'b01010;
  localparam logic [4:0] TYPE_CPL_LK   = 5'b01011;
  localparam logic [4:0] TYPE_FETCHADD = 5'b01100;
  localparam logic [4:0] TYPE_SWAP     = 5'b01101;
  localparam logic [4:0] TYPE_CAS      = 5'b01110;

  // Messages are 10rrr; rrr is the routing subfield
  localparam logic [1:0] TYPE_MSG_PREFIX = 2'b10;
  localparam logic [2:0] MSG_ROUTE_RC     = 3'b000;
  localparam logic [2:0] MSG_ROUTE_ADDR   = 3'b001;
  localparam logic [2:0] MSG_ROUTE_ID     = 3'b010;
  localparam logic [2:0] MSG_ROUTE_BCAST  = 3'b011;
  localparam logic [2:0] MSG_ROUTE_LOCAL  = 3'b100;
  localparam logic [2:0] MSG_ROUTE_GATHER = 3'b101;

  // Completion status
  localparam logic [2:0] CPL_SC  = 3'b000;
  localparam logic [2:0] CPL_UR  = 3'b001;
  localparam logic [2:0] CPL_CRS = 3'b010;
  localparam logic [2:0] CPL_CA  = 3'b100;

  // --------------------------------------------------------------------------
  // Header DW 0
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic [2:0] fmt;
    logic [4:0] tlp_type;
    logic       t9;
    logic [2:0] tc;
    logic       t8;
    logic       ido;
    logic       ln;
    logic       th;
    logic       td;
    logic       ep;
    logic       ro;
    logic       ns;
    logic [1:0] at;
    logic [9:0] length;
  } hdr_dw0_t;

  // Request DW 1
  typedef struct packed {
    logic [15:0] requester_id;
    logic [7:0]  tag;
    logic [3:0]  last_be;
    logic [3:0]  first_be;
  } req_dw1_t;

  // Completion DW 1 and DW 2
  typedef struct packed {
    logic [15:0] completer_id;
    logic [2:0]  status;
    logic        bcm;
    logic [11:0] byte_count;
  } cpl_dw1_t;

  typedef struct packed {
    logic [15:0] requester_id;
    logic [7:0]  tag;
    logic        reserved;
    logic [6:0]  lower_addr;
  } cpl_dw2_t;

  // Configuration request DW 2
  typedef struct packed {
    logic [7:0] bus;
    logic [4:0] device;
    logic [2:0] function_num;
    logic [3:0] reserved;
    logic [3:0] ext_reg;
    logic [5:0] reg_num;
    logic [1:0] reserved_low;
  } cfg_dw2_t;

  // --------------------------------------------------------------------------
  // Helpers
  // --------------------------------------------------------------------------
  function automatic logic fmt_has_data(input logic [2:0] fmt);
    return fmt[1];
  endfunction

  function automatic logic fmt_is_4dw(input logic [2:0] fmt);
    return fmt[0];
  endfunction

  function automatic logic type_is_msg(input logic [4:0] tlp_type);
    return tlp_type[4:3] == TYPE_MSG_PREFIX;
  endfunction

  function automatic logic type_is_cpl(input logic [4:0] tlp_type);
    return tlp_type == TYPE_CPL || tlp_type == TYPE_CPL_LK;
  endfunction

  function automatic logic type_is_atomic(input logic [4:0] tlp_type);
    return tlp_type == TYPE_FETCHADD || tlp_type == TYPE_SWAP || tlp_type == TYPE_CAS;
  endfunction

  // Broadcast from port 0 that the internal function copies downstream:
  // PME_Turn_Off, Unlock or vendor-defined, on TC0 and without data. The
  // whole Fmt is compared because DW 0 of a discarded TLP can be a prefix.
  function automatic logic copied_broadcast(input tlp_desc_t desc);
    hdr_dw0_t   dw0;
    logic [7:0] code;
    dw0  = hdr_dw0_t'(desc.dws[0]);
    code = desc.dws[1][7:0];
    return desc.cls == CLASS_P && !desc.acs_abort
           && type_is_msg(dw0.tlp_type) && dw0.tlp_type[2:0] == MSG_ROUTE_BCAST
           && dw0.fmt == FMT_4DW_NODATA && dw0.tc == 3'd0
           && (code == 8'h00 || code == 8'h19 || code == 8'h7E || code == 8'h7F);
  endfunction

  // Flow control class of a TLP
  function automatic tlp_class_e tlp_class(input logic [2:0] fmt, input logic [4:0] tlp_type);
    if (type_is_cpl(tlp_type)) begin
      return CLASS_CPL;
    end
    if (type_is_msg(tlp_type)) begin
      return CLASS_P;
    end
    if (tlp_type == TYPE_MEM && fmt_has_data(fmt)) begin
      return CLASS_P;
    end
    return CLASS_NP;
  endfunction

  // Payload DW count of a header whose length field is already range checked
  function automatic pay_dw_t payload_dw(input hdr_dw0_t dw0);
    if (!fmt_has_data(dw0.fmt)) begin
      return '0;
    end
    return pay_dw_t'(dw0.length);
  endfunction

  // Data credits of a payload: 16 bytes each
  function automatic tlp_credit_t data_credits(input pay_dw_t pay_dw);
    return tlp_credit_t'((9'(pay_dw) + 9'd3) >> 2);
  endfunction

endpackage
