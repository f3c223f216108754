module lbn_ram_fifo #(
    parameter int unsigned WIDTH = 16,
    parameter int unsigned DEPTH = 64,
    localparam int unsigned PointerWidth = unsigned'($clog2(DEPTH)),
    localparam int unsigned CountWidth = unsigned'($clog2(DEPTH + 1)) + 1
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  in_valid,
    output logic                  in_ready,
    input  logic [     WIDTH-1:0] in_data,
    output logic                  out_valid,
    input  logic                  out_ready,
    output logic [     WIDTH-1:0] out_data,
    output logic                  next_valid,
    output logic [     WIDTH-1:0] next_data,
    output logic                  empty,
    output logic [CountWidth-1:0] count
);

  localparam int unsigned BodyCountWidth = unsigned'($clog2(DEPTH + 1));
  localparam logic [BodyCountWidth-1:0] BodyFull = BodyCountWidth'(DEPTH);
  localparam logic [PointerWidth-1:0] LastPointer = PointerWidth'(DEPTH - 1);

  // Entries sit in the RAM body, then in the RAM read register, then in the output register.
  // A push into an empty FIFO goes straight to the output register to save the RAM round trip.
  logic                      push;
  logic                      pop;
  logic                      out_free;
  logic                      bypass;
  logic                      body_write;
  logic                      body_read;
  logic                      ram_out_move;
  logic [  PointerWidth-1:0] write_pointer_q;
  logic [  PointerWidth-1:0] read_pointer_q;
  logic [BodyCountWidth-1:0] body_count_q;
  logic [BodyCountWidth-1:0] body_count_next;
  logic                      ram_out_valid_q;
  logic                      out_valid_q;
  logic [         WIDTH-1:0] out_q;
  logic [         WIDTH-1:0] ram_read_data;
  logic                      in_ready_q;

  assign push = in_valid && in_ready_q;
  assign pop = out_valid_q && out_ready;
  assign out_free = !out_valid_q || pop;
  assign ram_out_move = out_free && ram_out_valid_q;
  assign bypass = push && out_free && !ram_out_valid_q && body_count_q == '0;
  assign body_write = push && !bypass;
  assign body_read = body_count_q != '0 && (!ram_out_valid_q || ram_out_move);

  // body
  lbn_ram_1r1w #(
      .DEPTH    (DEPTH),
      .WIDTH    (WIDTH),
      .USE_MACRO(1'b1)
  ) u_ram (
      .clk          (clk),
      .write_enable (body_write),
      .write_address(write_pointer_q),
      .write_data   (in_data),
      .write_mask   ({WIDTH{1'b1}}),
      .read_enable  (body_read),
      .read_address (read_pointer_q),
      .read_data    (ram_read_data)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_pointer_q <= '0;
    end else if (body_write) begin
      write_pointer_q <= write_pointer_q == LastPointer ? '0 : write_pointer_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_pointer_q <= '0;
    end else if (body_read) begin
      read_pointer_q <= read_pointer_q == LastPointer ? '0 : read_pointer_q + 1'b1;
    end
  end

  always_comb begin
    body_count_next = body_count_q;
    if (body_write && !body_read) body_count_next = body_count_q + 1'b1;
    else if (body_read && !body_write) body_count_next = body_count_q - 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      body_count_q <= '0;
    end else if (body_write != body_read) begin
      body_count_q <= body_count_next;
    end
  end

  // ram read register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ram_out_valid_q <= 1'b0;
    end else if (body_read || ram_out_move) begin
      ram_out_valid_q <= body_read;
    end
  end

  // output register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else if (out_free) begin
      out_valid_q <= ram_out_valid_q || bypass;
    end
  end

  always_ff @(posedge clk) begin
    if (ram_out_move) out_q <= ram_read_data;
    else if (bypass) out_q <= in_data;
  end

  // Ready has its own flop, reset low, so nothing is accepted while in reset. It ignores a read
  // in the same cycle, which keeps the consumer's handshake off this flop's input at the cost of
  // one cycle of ready low when the body is one short of full.
  logic [BodyCountWidth-1:0] body_count_pushed;

  assign body_count_pushed = body_count_q + BodyCountWidth'(push);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_ready_q <= 1'b0;
    end else begin
      in_ready_q <= body_count_pushed != BodyFull;
    end
  end

  assign in_ready = in_ready_q;
  assign out_valid = out_valid_q;
  assign out_data = out_q;
  assign next_valid = out_valid_q && ram_out_valid_q;
  assign next_data = ram_read_data;
  assign empty = !out_valid_q && !ram_out_valid_q && body_count_q == '0;
  assign count = CountWidth'(body_count_q) + CountWidth'(ram_out_valid_q) + CountWidth'(out_valid_q);

endmodule
