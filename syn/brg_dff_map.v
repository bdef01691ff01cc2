// flop mapping with the reset gate at the D pin
//
// ASAP7 has no flop with a synchronous reset, so the stock flow turns the reset into
// logic in front of a plain flop and lets technology mapping merge it into the data
// cone. The merged logic can take the reset value through the flop's own output, so a
// flop that starts unknown in a gate-level simulation stays unknown through reset,
// although the hardware resets. Here a flop whose set or reset acts whatever its
// enable gets a library gate between its data logic and its D pin. Technology mapping
// does not restructure library cells, so with the reset asserted the gate drives the
// reset value whatever the data logic gives. The enable multiplexers and inverters
// stay generic and are mapped with the rest of the logic.
//
// A set or reset that acts only while the flop is enabled is left to technology
// mapping. The design writes its reset ahead of every enable, so the tool infers this
// form from clear terms of the data path, such as the zeros shifted into a register,
// and a library gate there cost about 15 percent more cells in the ingress unit.
//
// Cell names follow the synthesis tool's internal flop cells: C clock, D data, E
// enable, R set or reset, Q output. The letters after the name give the clock edge,
// the reset level (N low, P high), the reset value and the enable level.
// $_SDFF_*   : reset over the data
// $_SDFFE_*  : reset over the enable
// $_SDFFCE_* : reset only where enabled
// Flops without a reset map to the same cell as in the stock flow.

module $_DFF_P_ (input C, input D, output Q);
  DFFHQx4_ASAP7_75t_R u_ff (.CLK(C), .D(D), .Q(Q));
endmodule

// reset over the data
module $_SDFF_PN0_ (input C, input D, input R, output Q);
  wire d_pin;
  AND2x2_ASAP7_75t_R u_rst (.A(R), .B(D), .Y(d_pin));
  DFFHQx4_ASAP7_75t_R u_ff (.CLK(C), .D(d_pin), .Q(Q));
endmodule

module $_SDFF_PN1_ (input C, input D, input R, output Q);
  wire d_pin;
  wire d_inv;
  \$_NOT_ u_inv (.A(D), .Y(d_inv));
  NAND2x1_ASAP7_75t_R u_rst (.A(R), .B(d_inv), .Y(d_pin));
  DFFHQx4_ASAP7_75t_R u_ff (.CLK(C), .D(d_pin), .Q(Q));
endmodule

module $_SDFF_PP0_ (input C, input D, input R, output Q);
  wire d_pin;
  wire d_inv;
  \$_NOT_ u_inv (.A(D), .Y(d_inv));
  NOR2x1_ASAP7_75t_R u_rst (.A(R), .B(d_inv), .Y(d_pin));
  DFFHQx4_ASAP7_75t_R u_ff (.CLK(C), .D(d_pin), .Q(Q));
endmodule

module $_SDFF_PP1_ (input C, input D, input R, output Q);
  wire d_pin;
  OR2x2_ASAP7_75t_R u_rst (.A(R), .B(D), .Y(d_pin));
  DFFHQx4_ASAP7_75t_R u_ff (.CLK(C), .D(d_pin), .Q(Q));
endmodule

// reset over the enable: the enable multiplexer comes before the reset gate
module $_SDFFE_PN0P_ (input C, input D, input E, input R, output Q);
  wire d_en;
  wire d_pin;
  \$_MUX_ u_en (.A(Q), .B(D), .S(E), .Y(d_en));
  AND2x2_ASAP7_75t_R u_rst (.A(R), .B(d_en), .Y(d_pin));
  DFFHQx4_ASAP7_75t_R u_ff (.CLK(C), .D(d_pin), .Q(Q));
endmodule

module $_SDFFE_PN0N_ (input C, input D, input E, input R, output Q);
  wire d_en;
  wire d_pin;
  \$_MUX_ u_en (.A(D), .B(Q), .S(E), .Y(d_en));
  AND2x2_ASAP7_75t_R u_rst (.A(R), .B(d_en), .Y(d_pin));
  DFFHQx4_ASAP7_75t_R u_ff (.CLK(C), .D(d_pin), .Q(Q));
endmodule

module $_SDFFE_PN1P_ (input C, input D, input E, input R, output Q);
  wire d_en;
  wire d_pin;
  \$_MUX_ u_en (.A(Q), .B(D), .S(E), .Y(d_en));
  wire d_en_inv;
  \$_NOT_ u_inv (.A(d_en), .Y(d_en_inv));
  NAND2x1_ASAP7_75t_R u_rst (.A(R), .B(d_en_inv), .Y(d_pin));
  DFFHQx4_ASAP7_75t_R u_ff (.CLK(C), .D(d_pin), .Q(Q));
endmodule

module $_SDFFE_PN1N_ (input C, input D, input E, input R, output Q);
  wire d_en;
  wire d_pin;
  \$_MUX_ u_en (.A(D), .B(Q), .S(E), .Y(d_en));
  wire d_en_inv;
  \$_NOT_ u_inv (.A(d_en), .Y(d_en_inv));
  NAND2x1_ASAP7_75t_R u_rst (.A(R), .B(d_en_inv), .Y(d_pin));
  DFFHQx4_ASAP7_75t_R u_ff (.CLK(C), .D(d_pin), .Q(Q));
endmodule

module $_SDFFE_PP0P_ (input C, input D, input E, input R, output Q);
  wire d_en;
  wire d_pin;
  \$_MUX_ u_en (.A(Q), .B(D), .S(E), .Y(d_en));
  wire d_en_inv;
  \$_NOT_ u_inv (.A(d_en), .Y(d_en_inv));
  NOR2x1_ASAP7_75t_R u_rst (.A(R), .B(d_en_inv), .Y(d_pin));
  DFFHQx4_ASAP7_75t_R u_ff (.CLK(C), .D(d_pin), .Q(Q));
endmodule

module $_SDFFE_PP0N_ (input C, input D, input E, input R, output Q);
  wire d_en;
  wire d_pin;
  \$_MUX_ u_en (.A(D), .B(Q), .S(E), .Y(d_en));
  wire d_en_inv;
  \$_NOT_ u_inv (.A(d_en), .Y(d_en_inv));
  NOR2x1_ASAP7_75t_R u_rst (.A(R), .B(d_en_inv), .Y(d_pin));
  DFFHQx4_ASAP7_75t_R u_ff (.CLK(C), .D(d_pin), .Q(Q));
endmodule

module $_SDFFE_PP1P_ (input C, input D, input E, input R, output Q);
  wire d_en;
  wire d_pin;
  \$_MUX_ u_en (.A(Q), .B(D), .S(E), .Y(d_en));
  OR2x2_ASAP7_75t_R u_rst (.A(R), .B(d_en), .Y(d_pin));
  DFFHQx4_ASAP7_75t_R u_ff (.CLK(C), .D(d_pin), .Q(Q));
endmodule

module $_SDFFE_PP1N_ (input C, input D, input E, input R, output Q);
  wire d_en;
  wire d_pin;
  \$_MUX_ u_en (.A(D), .B(Q), .S(E), .Y(d_en));
  OR2x2_ASAP7_75t_R u_rst (.A(R), .B(d_en), .Y(d_pin));
  DFFHQx4_ASAP7_75t_R u_ff (.CLK(C), .D(d_pin), .Q(Q));
endmodule

// reset only where enabled: generic gates before the enable multiplexer
module $_SDFFCE_PN0P_ (input C, input D, input E, input R, output Q);
  wire d_rst;
  wire d_pin;
  \$_AND_ u_rst (.A(R), .B(D), .Y(d_rst));
  \$_MUX_ u_en (.A(Q), .B(d_rst), .S(E), .Y(d_pin));
  DFFHQx4_ASAP7_75t_R u_ff (.CLK(C), .D(d_pin), .Q(Q));
endmodule

module $_SDFFCE_PN0N_ (input C, input D, input E, input R, output Q);
  wire d_rst;
  wire d_pin;
  \$_AND_ u_rst (.A(R), .B(D), .Y(d_rst));
  \$_MUX_ u_en (.A(d_rst), .B(Q), .S(E), .Y(d_pin));
  DFFHQx4_ASAP7_75t_R u_ff (.CLK(C), .D(d_pin), .Q(Q));
endmodule

module $_SDFFCE_PN1P_ (input C, input D, input E, input R, output Q);
  wire d_rst;
  wire d_pin;
  wire d_inv;
  \$_NOT_ u_inv (.A(D), .Y(d_inv));
  \$_NAND_ u_rst (.A(R), .B(d_inv), .Y(d_rst));
  \$_MUX_ u_en (.A(Q), .B(d_rst), .S(E), .Y(d_pin));
  DFFHQx4_ASAP7_75t_R u_ff (.CLK(C), .D(d_pin), .Q(Q));
endmodule

module $_SDFFCE_PN1N_ (input C, input D, input E, input R, output Q);
  wire d_rst;
  wire d_pin;
  wire d_inv;
  \$_NOT_ u_inv (.A(D), .Y(d_inv));
  \$_NAND_ u_rst (.A(R), .B(d_inv), .Y(d_rst));
  \$_MUX_ u_en (.A(d_rst), .B(Q), .S(E), .Y(d_pin));
  DFFHQx4_ASAP7_75t_R u_ff (.CLK(C), .D(d_pin), .Q(Q));
endmodule

module $_SDFFCE_PP0P_ (input C, input D, input E, input R, output Q);
  wire d_rst;
  wire d_pin;
  wire d_inv;
  \$_NOT_ u_inv (.A(D), .Y(d_inv));
  \$_NOR_ u_rst (.A(R), .B(d_inv), .Y(d_rst));
  \$_MUX_ u_en (.A(Q), .B(d_rst), .S(E), .Y(d_pin));
  DFFHQx4_ASAP7_75t_R u_ff (.CLK(C), .D(d_pin), .Q(Q));
endmodule

module $_SDFFCE_PP0N_ (input C, input D, input E, input R, output Q);
  wire d_rst;
  wire d_pin;
  wire d_inv;
  \$_NOT_ u_inv (.A(D), .Y(d_inv));
  \$_NOR_ u_rst (.A(R), .B(d_inv), .Y(d_rst));
  \$_MUX_ u_en (.A(d_rst), .B(Q), .S(E), .Y(d_pin));
  DFFHQx4_ASAP7_75t_R u_ff (.CLK(C), .D(d_pin), .Q(Q));
endmodule

module $_SDFFCE_PP1P_ (input C, input D, input E, input R, output Q);
  wire d_rst;
  wire d_pin;
  \$_OR_ u_rst (.A(R), .B(D), .Y(d_rst));
  \$_MUX_ u_en (.A(Q), .B(d_rst), .S(E), .Y(d_pin));
  DFFHQx4_ASAP7_75t_R u_ff (.CLK(C), .D(d_pin), .Q(Q));
endmodule

module $_SDFFCE_PP1N_ (input C, input D, input E, input R, output Q);
  wire d_rst;
  wire d_pin;
  \$_OR_ u_rst (.A(R), .B(D), .Y(d_rst));
  \$_MUX_ u_en (.A(d_rst), .B(Q), .S(E), .Y(d_pin));
  DFFHQx4_ASAP7_75t_R u_ff (.CLK(C), .D(d_pin), .Q(Q));
endmodule
