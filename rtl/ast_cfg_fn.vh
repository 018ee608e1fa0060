// ============================================================================
// ast_cfg_fn.vh : constant functions over the cluster tables
// ============================================================================
// Included inside module bodies after ast_defs.vh. Modules that use it take
// the per-port tables as parameters named NUM_PORTS, PORT_WORDS, PORT_CMUX,
// PORT_WIDTH, PORT_LAT and PORT_GROUP, with port 0 in the low field.

// ----------------------------------------------------------------------------
// Ceiling log2
// ----------------------------------------------------------------------------
function integer ast_clog2;
  input integer value;
  integer bits;
  begin
    bits = 0;
    while ((1 << bits) < value) bits = bits + 1;
    ast_clog2 = bits;
  end
endfunction

// ----------------------------------------------------------------------------
// Per-port fields
// ----------------------------------------------------------------------------
function integer ast_port_words;
  input [AST_MAX_PORTS*AST_CFG_WORDS_W-1:0] table_words;
  input integer port;
  begin
    ast_port_words = {
      {(32 - AST_CFG_WORDS_W) {1'b0}}, table_words[port*AST_CFG_WORDS_W+:AST_CFG_WORDS_W]
    };
  end
endfunction

function integer ast_port_cmux;
  input [AST_MAX_PORTS*AST_CFG_CMUX_W-1:0] table_cmux;
  input integer port;
  begin
    ast_port_cmux = {
      {(32 - AST_CFG_CMUX_W) {1'b0}}, table_cmux[port*AST_CFG_CMUX_W+:AST_CFG_CMUX_W]
    };
  end
endfunction

function integer ast_port_width;
  input [AST_MAX_PORTS*AST_CFG_WIDTH_W-1:0] table_width;
  input integer port;
  begin
    ast_port_width = {
      {(32 - AST_CFG_WIDTH_W) {1'b0}}, table_width[port*AST_CFG_WIDTH_W+:AST_CFG_WIDTH_W]
    };
  end
endfunction

function integer ast_port_lat;
  input [AST_MAX_PORTS*AST_CFG_LAT_W-1:0] table_lat;
  input integer port;
  begin
    ast_port_lat = {{(32 - AST_CFG_LAT_W) {1'b0}}, table_lat[port*AST_CFG_LAT_W+:AST_CFG_LAT_W]};
  end
endfunction

function integer ast_port_group;
  input [AST_MAX_PORTS*AST_CFG_GROUP_W-1:0] table_group;
  input integer port;
  begin
    ast_port_group = {
      {(32 - AST_CFG_GROUP_W) {1'b0}}, table_group[port*AST_CFG_GROUP_W+:AST_CFG_GROUP_W]
    };
  end
endfunction

// ----------------------------------------------------------------------------
// Per-group values
// ----------------------------------------------------------------------------
// ports of group g, one bit per port
function [AST_MAX_PORTS-1:0] ast_group_ports;
  input [AST_MAX_PORTS*AST_CFG_GROUP_W-1:0] table_group;
  input integer num_ports;
  input integer group;
  integer port;
  begin
    ast_group_ports = {AST_MAX_PORTS{1'b0}};
    for (port = 0; port < num_ports; port = port + 1)
    if ({{(32 - AST_CFG_GROUP_W){1'b0}}, table_group[port*AST_CFG_GROUP_W+:AST_CFG_GROUP_W]} == group)
      ast_group_ports[port] = 1'b1;
  end
endfunction

// group latency Lg, the largest latency of the group, 0 for an empty group
function integer ast_group_lat;
  input [AST_MAX_PORTS*AST_CFG_LAT_W-1:0] table_lat;
  input [AST_MAX_PORTS*AST_CFG_GROUP_W-1:0] table_group;
  input integer num_ports;
  input integer group;
  integer port;
  integer lat;
  begin
    ast_group_lat = 0;
    for (port = 0; port < num_ports; port = port + 1) begin
      lat = {{(32 - AST_CFG_LAT_W) {1'b0}}, table_lat[port*AST_CFG_LAT_W+:AST_CFG_LAT_W]};
      if ({{(32 - AST_CFG_GROUP_W){1'b0}}, table_group[port*AST_CFG_GROUP_W+:AST_CFG_GROUP_W]} == group && lat > ast_group_lat)
        ast_group_lat = lat;
    end
  end
endfunction

// words of the group, taken from its first port, 0 for an empty group
function integer ast_group_words;
  input [AST_MAX_PORTS*AST_CFG_WORDS_W-1:0] table_words;
  input [AST_MAX_PORTS*AST_CFG_GROUP_W-1:0] table_group;
  input integer num_ports;
  input integer group;
  integer port;
  begin
    ast_group_words = 0;
    for (port = num_ports - 1; port >= 0; port = port - 1)
    if ({{(32 - AST_CFG_GROUP_W){1'b0}}, table_group[port*AST_CFG_GROUP_W+:AST_CFG_GROUP_W]} == group)
      ast_group_words = {
        {(32 - AST_CFG_WORDS_W) {1'b0}}, table_words[port*AST_CFG_WORDS_W+:AST_CFG_WORDS_W]
      };
  end
endfunction

// column mux of the group, taken from its first port, 1 for an empty group
function integer ast_group_cmux;
  input [AST_MAX_PORTS*AST_CFG_CMUX_W-1:0] table_cmux;
  input [AST_MAX_PORTS*AST_CFG_GROUP_W-1:0] table_group;
  input integer num_ports;
  input integer group;
  integer port;
  begin
    ast_group_cmux = 1;
    for (port = num_ports - 1; port >= 0; port = port - 1)
    if ({{(32 - AST_CFG_GROUP_W){1'b0}}, table_group[port*AST_CFG_GROUP_W+:AST_CFG_GROUP_W]} == group)
      ast_group_cmux = {
        {(32 - AST_CFG_CMUX_W) {1'b0}}, table_cmux[port*AST_CFG_CMUX_W+:AST_CFG_CMUX_W]
      };
  end
endfunction
