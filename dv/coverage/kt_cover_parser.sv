// Cover points of the receive parser: packet classes, headers, errors and admission.
`include "kt_assert.svh"

module kt_cover_parser (
    input logic       clk_i,
    input logic       rst_ni,
    input logic       push_i,
    input logic       keyed_i,
    input logic       no_l4_i,
    input logic       ip_i,
    input logic       ipv6_i,
    input logic       key_v6_i,
    input logic       parse_err_i,
    input logic       len_sat_i,
    input logic [5:0] pay_bytes_i,
    input logic       first_beat_i,
    input logic       vlan_outer_i,
    input logic       vlan_inner_i,
    input logic       first_accept_i,
    input logic       port_mode_i,
    input logic [1:0] tuser_i,
    input logic       tvalid_i,
    input logic       mid_i,
    input logic       slice_ready_i,
    input logic       late_keep_i
);

  localparam logic [5:0] WindowBytes = 6'd32;

  // PACKET CLASSES
  `KT_COVER(keyed_v4_l4, push_i && keyed_i && !no_l4_i && !ipv6_i)
  `KT_COVER(keyed_v6_l4, push_i && keyed_i && !no_l4_i && ipv6_i)
  `KT_COVER(keyed_v4_no_l4, push_i && no_l4_i && !ipv6_i)
  `KT_COVER(keyed_v6_no_l4, push_i && no_l4_i && ipv6_i)
  `KT_COVER(other_version, push_i && ip_i && (ipv6_i != key_v6_i) && !parse_err_i)
  `KT_COVER(non_ip, push_i && !ip_i && !parse_err_i)
  `KT_COVER(parse_error, push_i && parse_err_i)

  // HEADERS AND PAYLOAD
  `KT_COVER(one_vlan, first_beat_i && vlan_outer_i && !vlan_inner_i)
  `KT_COVER(two_vlans, first_beat_i && vlan_inner_i)
  `KT_COVER(length_saturated, push_i && len_sat_i)
  `KT_COVER(no_payload, push_i && keyed_i && !no_l4_i && pay_bytes_i == '0)
  `KT_COVER(short_payload, push_i && keyed_i && pay_bytes_i != '0 && pay_bytes_i < WindowBytes)
  `KT_COVER(full_window, push_i && pay_bytes_i == WindowBytes)
  `KT_COVER(late_keep_fault, late_keep_i)

  // PORTS IN 4x25G MODE
  `KT_COVER(port_0, first_accept_i && port_mode_i && tuser_i == 2'd0)
  `KT_COVER(port_1, first_accept_i && port_mode_i && tuser_i == 2'd1)
  `KT_COVER(port_2, first_accept_i && port_mode_i && tuser_i == 2'd2)
  `KT_COVER(port_3, first_accept_i && port_mode_i && tuser_i == 2'd3)

  // Packet stream held with a frame half through
  `KT_COVER(pkt_held_mid_frame, tvalid_i && mid_i && !slice_ready_i)

  // Reset falls with a frame half through
  logic mid_frame_q;

  always_ff @(posedge clk_i) begin
    mid_frame_q <= rst_ni && mid_i;
  end

  `KT_COVER(reset_mid_frame, !rst_ni && mid_frame_q, clk_i, 1'b1)

endmodule
