// Port class cases

module port_case_flop (
    input  logic clk,
    input  logic d,
    output logic y
);
  always_ff @(posedge clk) y <= d;
endmodule

module port_case_select (
    input  logic clk,
    input  logic [2:0] d,
    output logic y
);
  logic select;
  logic [1:0] data;

  always_ff @(posedge clk) begin
    select <= d[0];
    data   <= d[2:1];
  end

  assign y = select ? data[1] : data[0];
endmodule

module port_case_gate (
    input  logic clk,
    input  logic [1:0] d,
    output logic y
);
  logic [1:0] q;

  always_ff @(posedge clk) q <= d;

  assign y = q[0] & q[1];
endmodule

module port_case_vote (
    input  logic clk,
    input  logic [11:0] d,
    output logic [3:0] sum_of_products,
    output logic factored,
    output logic selected,
    output logic compared
);
  logic [3:0] first;
  logic [3:0] second;
  logic [3:0] third;

  always_ff @(posedge clk) begin
    first  <= d[3:0];
    second <= d[7:4];
    third  <= d[11:8];
  end

  // Write the same majority in the forms the front end meets
  assign sum_of_products = (first & second) | (first & third) | (second & third);
  assign factored = (first[0] & (second[0] | third[0])) | (second[0] & third[0]);
  assign selected = first[1] ? (second[1] | third[1]) : (second[1] & third[1]);
  assign compared = (first[2] == second[2]) ? first[2] : third[2];
endmodule

module port_case_not_vote (
    input  logic clk,
    input  logic [3:0] d,
    output logic one_sided,
    output logic enabled,
    output logic inverted,
    output logic of_selects
);
  logic [3:0] q;

  always_ff @(posedge clk) q <= d;

  // Keep each bit close to a vote without being one
  assign one_sided = (q[0] & q[1]) | q[2];
  assign enabled = ((q[0] & q[1]) | (q[0] & q[2]) | (q[1] & q[2])) & q[3];
  assign inverted = (~q[0] & ~q[1]) | (~q[0] & ~q[2]) | (~q[1] & ~q[2]);

  // Vote three selects of flops rather than three flops
  logic [2:0] picked;
  assign picked = q[3] ? q[2:0] : ~q[2:0];
  assign of_selects = (picked[0] & picked[1]) | (picked[0] & picked[2]) | (picked[1] & picked[2]);
endmodule

module port_case_input (
    input  logic clk,
    input  logic [1:0] d,
    output logic y
);
  logic q;

  always_ff @(posedge clk) q <= d[0];

  assign y = q & d[1];
endmodule

module port_case_logic (
    input  logic clk,
    input  logic [3:0] d,
    output logic [1:0] y
);
  logic [1:0] a;
  logic [1:0] b;

  always_ff @(posedge clk) begin
    a <= d[1:0];
    b <= d[3:2];
  end

  assign y = a + b;
endmodule

module port_case_top (
    input  logic clk,
    input  logic [11:0] d,
    output logic flop,
    output logic select,
    output logic gate,
    output logic [3:0] vote,
    output logic not_vote,
    output logic input_path,
    output logic [1:0] logic_out
);
  logic factored;
  logic selected;
  logic compared;
  logic enabled;
  logic inverted;
  logic of_selects;

  port_case_flop u_flop (
      .clk(clk),
      .d  (d[0]),
      .y  (flop)
  );

  port_case_select u_select (
      .clk(clk),
      .d  (d[2:0]),
      .y  (select)
  );

  port_case_gate u_gate (
      .clk(clk),
      .d  (d[1:0]),
      .y  (gate)
  );

  port_case_vote u_vote (
      .clk            (clk),
      .d              (d),
      .sum_of_products(vote),
      .factored       (factored),
      .selected       (selected),
      .compared       (compared)
  );

  port_case_not_vote u_not_vote (
      .clk       (clk),
      .d         (d[3:0]),
      .one_sided (not_vote),
      .enabled   (enabled),
      .inverted  (inverted),
      .of_selects(of_selects)
  );

  port_case_input u_input (
      .clk(clk),
      .d  (d[1:0]),
      .y  (input_path)
  );

  port_case_logic u_logic (
      .clk(clk),
      .d  (d[3:0]),
      .y  (logic_out)
  );
endmodule
