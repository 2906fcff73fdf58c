// Behavioural logic core with sixteen scan chains and a capture clock controller.
module shk_core_model #(
    parameter int INDEX = 0,
    parameter int CHANNELS = 16,
    parameter int MAX_LENGTH = 1024
) (
    input logic clk,
    input logic rst_n,
    input logic [CHANNELS-1:0] scan_in,
    input logic scan_en,
    input logic shift_en,
    input logic capture_req,
    output logic [CHANNELS-1:0] scan_out,
    output logic capture_ack
);

  typedef enum int {
    CLOCK_IDLE,
    CLOCK_WAIT,
    CLOCK_ACK,
    CLOCK_DROP
  } clock_state_t;

  typedef enum int {
    ACK_NORMAL,
    ACK_STUCK_HIGH,  // acknowledge high whatever the request, no capture
    ACK_NEVER,  // requests ignored, acknowledge low
    ACK_SAME_CYCLE  // acknowledge in the first request cycle
  } ack_mode_t;

  // CHAINS
  // Each chain is a ring. Position 0, at the scan output, is ring[head].
  bit ring[CHANNELS][MAX_LENGTH];
  int length[CHANNELS];
  int head[CHANNELS];
  logic [CHANNELS-1:0] out_bits = '0;
  logic ack_bit = 1'b0;

  // CLOCK CONTROLLER
  int ack_delay = 1;  // cycles from the first request cycle to the acknowledge
  int drop_delay = 1;  // cycles from the request falling to the acknowledge falling
  int delay_at[int unsigned];  // acknowledge delay of one capture
  bit flip[longint unsigned];  // captured bits to invert, by capture, channel and position
  int unsigned captures = 0;
  ack_mode_t ack_mode = ACK_NORMAL;
  clock_state_t clock_state = CLOCK_IDLE;
  int count = 0;
  int target = 0;
  logic idle_before = 1'b1;  // clock controller idle at the last edge

  // ACTIVITY
  longint shift_count = 0;
  bit shift_in_capture = 1'b0;  // a shift was asked for in a capture cycle

  assign scan_out = out_bits;
  // The same-cycle answer is taken from registered state only, so the
  // block never sees it change at the clock edge that samples it.
  assign capture_ack = ack_bit |
      (ack_mode == ACK_SAME_CYCLE && capture_req === 1'b1 && idle_before);

  initial begin
    for (int ch = 0; ch < CHANNELS; ch++) begin
      length[ch] = 1;
      head[ch]   = 0;
      for (int p = 0; p < MAX_LENGTH; p++) ring[ch][p] = 1'b0;
    end
  end

  // HASHES
  // The stream model implements the same two functions.
  function automatic int unsigned mix(int unsigned value);  /*verilator no_inline_task*/
    int unsigned x;
    x = value;
    x = x ^ (x >> 16);
    x = x * 32'h7FEB352D;
    x = x ^ (x >> 15);
    x = x * 32'h846CA68B;
    x = x ^ (x >> 16);
    return x;
  endfunction

  function automatic bit fill_bit(int unsigned seed, int channel, int position);
    /*verilator no_inline_task*/
    int unsigned x;
    x = seed * 32'h9E3779B1 + (INDEX * CHANNELS + channel) * 32'h85EBCA77 + position * 32'hC2B2AE3D;
    return mix(x) & 1;
  endfunction

  function automatic bit capture_bit(int unsigned capture, int channel, int position);
    /*verilator no_inline_task*/
    int unsigned x;
    x = capture * 32'h27D4EB2F + (INDEX * CHANNELS + channel) * 32'h85EBCA77 +
        position * 32'hC2B2AE3D + 32'h165667B1;
    return mix(x) & 1;
  endfunction

  function automatic longint unsigned flip_key(int unsigned capture, int channel, int position);
    /*verilator no_inline_task*/
    return {capture, 16'(channel), 16'(position)};
  endfunction

  function automatic logic [CHANNELS-1:0] outputs();  /*verilator no_inline_task*/
    logic [CHANNELS-1:0] value;
    for (int ch = 0; ch < CHANNELS; ch++) value[ch] = ring[ch][head[ch]];
    return value;
  endfunction

  function automatic bit chain_bit(int channel, int position);  /*verilator no_inline_task*/
    return ring[channel][(head[channel]+position)%length[channel]];
  endfunction

  // SETUP FROM THE TESTS
  // Only while the node is idle. The scan output follows at the next clock edge.
  task automatic set_length(int channel, int value);  /*verilator no_inline_task*/
    length[channel] = value;
    head[channel]   = 0;
  endtask

  task automatic fill(int unsigned seed);  /*verilator no_inline_task*/
    for (int ch = 0; ch < CHANNELS; ch++) begin
      head[ch] = 0;
      for (int p = 0; p < length[ch]; p++) ring[ch][p] = fill_bit(seed, ch, p);
    end
  endtask

  task automatic set_timing(int acknowledge, int drop);  /*verilator no_inline_task*/
    ack_delay  = acknowledge < 1 ? 1 : acknowledge;
    drop_delay = drop < 1 ? 1 : drop;
  endtask

  task automatic set_delay_at(int unsigned capture, int delay);  /*verilator no_inline_task*/
    delay_at[capture] = delay < 1 ? 1 : delay;
  endtask

  // 0 normal, 1 stuck high, 2 never rises, 3 same cycle. The task is kept inline, since
  // out of line its nonblocking writes would become a forked process in Verilator.
  task automatic set_ack_mode(int mode);
    ack_mode = ack_mode_t'(mode);
    clock_state = CLOCK_IDLE;
    idle_before <= 1'b1;
    ack_bit <= (ack_mode == ACK_STUCK_HIGH);
  endtask

  task automatic inject(int unsigned capture, int channel, int position);
    /*verilator no_inline_task*/
    flip[flip_key(capture, channel, position)] = 1'b1;
  endtask

  task automatic clear();  /*verilator no_inline_task*/
    captures = 0;
    delay_at.delete();
    flip.delete();
    shift_count = 0;
    shift_in_capture = 1'b0;
    ack_mode = ACK_NORMAL;
  endtask

  // CAPTURE FUNCTION
  function automatic void capture();  /*verilator no_inline_task*/
    bit old[MAX_LENGTH];
    int n;
    /*verilator unroll_disable*/
    for (int ch = 0; ch < CHANNELS; ch++) begin
      n = length[ch];
      for (int p = 0; p < n; p++) old[p] = ring[ch][(head[ch]+p)%n];
      for (int p = 0; p < n; p++) begin
        ring[ch][p] = old[p] ^ (old[(p+1)%n] & old[(p+2)%n]) ^ capture_bit(captures, ch, p);
        if (flip.exists(flip_key(captures, ch, p))) ring[ch][p] = !ring[ch][p];
      end
      head[ch] = 0;
    end
    captures++;
  endfunction

  function automatic void shift(input logic [CHANNELS-1:0] bits);  /*verilator no_inline_task*/
    for (int ch = 0; ch < CHANNELS; ch++) begin
      ring[ch][head[ch]] = bits[ch];
      head[ch] = (head[ch] + 1) % length[ch];
    end
    shift_count++;
  endfunction

  function automatic int delay_now();  /*verilator no_inline_task*/
    if (delay_at.exists(captures)) return delay_at[captures];
    return ack_delay;
  endfunction

  // CLOCKED BEHAVIOUR
  always @(posedge clk) begin
    bit captured;
    captured = 1'b0;
    if (!rst_n) begin
      clock_state = CLOCK_IDLE;
      ack_bit <= 1'b0;
      count = 0;
    end else if (ack_mode == ACK_STUCK_HIGH) begin
      clock_state = CLOCK_IDLE;
      ack_bit <= 1'b1;
    end else begin
      case (clock_state)
        CLOCK_IDLE: begin
          if (capture_req === 1'b1 && ack_mode inside {ACK_NORMAL, ACK_SAME_CYCLE}) begin
            target = ack_mode == ACK_SAME_CYCLE ? 1 : delay_now();
            count  = 1;
            if (count >= target) begin
              capture();
              captured = 1'b1;
              ack_bit <= 1'b1;
              clock_state = CLOCK_ACK;
            end else begin
              clock_state = CLOCK_WAIT;
            end
          end
        end
        CLOCK_WAIT: begin
          if (capture_req !== 1'b1) begin
            clock_state = CLOCK_IDLE;
          end else begin
            count++;
            if (count >= target) begin
              capture();
              captured = 1'b1;
              ack_bit <= 1'b1;
              clock_state = CLOCK_ACK;
            end
          end
        end
        CLOCK_ACK: begin
          if (capture_req !== 1'b1) begin
            count = 1;
            if (count >= drop_delay) begin
              ack_bit <= 1'b0;
              clock_state = CLOCK_IDLE;
            end else begin
              clock_state = CLOCK_DROP;
            end
          end
        end
        default: begin
          count++;
          if (count >= drop_delay) begin
            ack_bit <= 1'b0;
            clock_state = CLOCK_IDLE;
          end
        end
      endcase
    end

    // A capture edge takes no shift, and the testbench reports the collision.
    if (shift_en === 1'b1) begin
      if (captured) shift_in_capture = 1'b1;
      else shift(scan_in);
    end
    out_bits <= outputs();
    idle_before <= clock_state == CLOCK_IDLE;
  end

endmodule
