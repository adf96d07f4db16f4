// Parent netlist for the test of syn/cut_children.py
module cut_parent(i_clk, i_a, i_b, o_x, o_y, o_z);
  input i_clk;
  input i_a;
  input [1:0] i_b;
  output o_x;
  output [1:0] o_y;
  output o_z;
  wire n1;
  wire n2;
  wire n3;
  wire n4;
  wire q;

  // i_b[0] reaches a child alone, o_x drives a child and a port, and o_y is driven by both sides
  cut_kid \g_kid[0].u_kid  (
    .i_p(i_b[0]),
    .i_q(o_x),
    .i_k(1'b1),
    .o_r(n1),
    .o_s(o_y[0]),
    .o_t(n3)
  );

  // n3 joins the two children alone, n4 comes from a tie cell, and the child takes a parameter
  cut_other #(.DEPTH(32'sh00000010)) u_other (
    .i_p(n2),
    .i_q(n3),
    .i_r(n4),
    .o_z(o_z)
  );

  INVx1_ASAP7_75t_R u_inv (
    .A(n1),
    .Y(n2)
  );
  AND2x2_ASAP7_75t_R u_and (
    .A(i_a),
    .B(i_b[1]),
    .Y(o_x)
  );
  DFFHQNx1_ASAP7_75t_R \q_r$_DFF_P_  (
    .CLK(i_clk),
    .D(o_x),
    .QN(q)
  );
  INVx1_ASAP7_75t_R u_out (
    .A(q),
    .Y(o_y[1])
  );
  TIELOx1_ASAP7_75t_R u_tie (
    .L(n4)
  );
endmodule
