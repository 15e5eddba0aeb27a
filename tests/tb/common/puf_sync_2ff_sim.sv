// Simulation model of the two-flop synchronizer (specification sections 16
// and 17.3): the first flop resolves to a random 0 or 1, never X, when its
// input changed within an aperture before the sampling edge.
`timescale 1ns / 1ps
module puf_sync_2ff #(
    parameter bit RESET_VALUE = 1'b0
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic async_i,
    output logic sync_o
);

  localparam int unsigned DEFAULT_APERTURE_PS = 100;
  localparam longint unsigned DEFAULT_SEED = 64'd1;
  localparam longint unsigned GOLDEN_GAMMA = 64'h9E37_79B9_7F4A_7C15;

  // Coverage figures, read hierarchically by the benches.
  int unsigned meta_count = 0;  // sampling edges that fell inside the aperture
  int unsigned sample_count = 0;  // sampling edges out of reset

  realtime aperture_ns;
  realtime async_change_time;
  longint unsigned rng_state;
  logic meta_q;
  logic sync_q;

  // The simulator keeps one $urandom stream per thread, so each instance draws
  // from its own generator; the bench's stimulus stream stays untouched.
  function automatic longint unsigned name_hash(string name);
    longint unsigned hash;
    hash = 64'hCBF2_9CE4_8422_2325;
    for (int i = 0; i < name.len(); i++) begin
      hash = (hash ^ longint'(name[i])) * 64'h0000_0100_0000_01B3;
    end
    return hash;
  endfunction

  function automatic logic random_bit();
    longint unsigned mixed;
    rng_state = rng_state + GOLDEN_GAMMA;
    mixed = rng_state;
    mixed = (mixed ^ (mixed >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    mixed = (mixed ^ (mixed >> 27)) * 64'h94D0_49BB_1331_11EB;
    mixed = mixed ^ (mixed >> 31);
    return mixed[63];
  endfunction

  initial begin
    int unsigned aperture_ps;
    longint unsigned seed;
    if (!$value$plusargs("sync_aperture_ps=%d", aperture_ps)) aperture_ps = DEFAULT_APERTURE_PS;
    if (!$value$plusargs("sync_seed=%d", seed)) seed = DEFAULT_SEED;
    aperture_ns = real'(aperture_ps) / 1000.0;
    rng_state = seed ^ name_hash($sformatf("%m"));
    async_change_time = -1.0e9;
  end

  // Time of the last input change. Written as an event-control loop: a plain
  // "always @(async_i)" block with this body never ran in the simulator.
  always begin
    @(async_i);
    async_change_time = $realtime;
  end

  // A plain always block: the generator state is also set by the initial block.
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meta_q <= RESET_VALUE;
      sync_q <= RESET_VALUE;
    end else begin
      sample_count <= sample_count + 1;
      if ($isunknown(async_i) || ($realtime - async_change_time) < aperture_ns) begin
        meta_q <= random_bit();
        meta_count <= meta_count + 1;
      end else begin
        meta_q <= async_i;
      end
      sync_q <= meta_q;
    end
  end

  assign sync_o = sync_q;

endmodule
