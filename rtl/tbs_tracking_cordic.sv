// Pipelined vectoring CORDIC shared by every discriminator of the tracking loops
//
// A vector in the left half plane is first turned by half a turn. Sixteen stages, one
// iteration each, then drive the vector onto the positive x axis while z collects the
// angle in 1/65,536 turn. One vector can enter every cycle, and its tag travels with it.
module tbs_tracking_cordic
  import tbs_pkg::*;
  import tbs_tracking_pkg::*;
  import tbs_tracking_cordic_pkg::*;
#(
    parameter int unsigned VECTOR_TAG_W = 2
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              flush,
    input  logic                              cordic_in_valid,
    input  logic           [VECTOR_TAG_W-1:0] cordic_in_tag,
    input  cordic_vector_t                    cordic_in_vector,
    output logic                              cordic_out_valid,
    output logic           [VECTOR_TAG_W-1:0] cordic_out_tag,
    output logic           [     ANGLE_W-1:0] cordic_out_angle,
    output logic           [ MAGNITUDE_W-1:0] cordic_out_magnitude
);

  localparam int unsigned GUARD_SHIFT = 4;
  localparam int unsigned WORK_W = CORDIC_W + GUARD_SHIFT + 2;
  localparam int unsigned STAGES = CORDIC_ITERATIONS + 1;
  localparam logic [ANGLE_W-1:0] HALF_TURN = ANGLE_W'(1) << (ANGLE_W - 1);

  typedef struct packed {
    logic signed [WORK_W-1:0] x;
    logic signed [WORK_W-1:0] y;
    logic [ANGLE_W-1:0] z;
    logic [VECTOR_TAG_W-1:0] tag;
  } work_t;

  localparam int unsigned TURN_X = 0;
  localparam int unsigned TURN_Y = 1;
  localparam int unsigned TURN_Z = 2;
  localparam int unsigned TURN_COPIES = 3;

  logic  [STAGES-1:0] valid_q;
  work_t              work_q  [STAGES];

  // Pre-rotation into the right half plane
  work_t              entry;

  always_comb begin
    entry.tag = cordic_in_tag;
    if (cordic_in_vector.x < 0) begin
      entry.x = -(WORK_W'(cordic_in_vector.x) <<< GUARD_SHIFT);
      entry.y = -(WORK_W'(cordic_in_vector.y) <<< GUARD_SHIFT);
      entry.z = HALF_TURN;
    end else begin
      entry.x = WORK_W'(cordic_in_vector.x) <<< GUARD_SHIFT;
      entry.y = WORK_W'(cordic_in_vector.y) <<< GUARD_SHIFT;
      entry.z = '0;
    end
  end

  // Turn direction of each stage, one copy per rail. The sign of y would otherwise steer all
  // three adders of the next iteration from one flop, and that fan-out alone misses the clock.
  (* keep *)
  logic [TURN_COPIES-1:0] turn_negative_q[CORDIC_ITERATIONS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else if (flush) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[STAGES-2:0], cordic_in_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (cordic_in_valid) begin
      work_q[0] <= entry;
      turn_negative_q[0] <= {TURN_COPIES{entry.y < 0}};
    end
  end

  // Iterations
  for (genvar iteration = 0; iteration < CORDIC_ITERATIONS; iteration++) begin : g_iteration
    work_t current;
    work_t next;

    assign current = work_q[iteration];

    always_comb begin
      next.tag = current.tag;
      if (!turn_negative_q[iteration][TURN_X]) begin
        next.x = current.x + (current.y >>> iteration);
      end else begin
        next.x = current.x - (current.y >>> iteration);
      end
      if (!turn_negative_q[iteration][TURN_Y]) begin
        next.y = current.y - (current.x >>> iteration);
      end else begin
        next.y = current.y + (current.x >>> iteration);
      end
      if (!turn_negative_q[iteration][TURN_Z]) begin
        next.z = current.z + CORDIC_ANGLES[iteration];
      end else begin
        next.z = current.z - CORDIC_ANGLES[iteration];
      end
    end

    always_ff @(posedge clk) begin
      if (valid_q[iteration]) begin
        work_q[iteration+1] <= next;
      end
    end

    if (iteration + 1 < CORDIC_ITERATIONS) begin : g_turn
      always_ff @(posedge clk) begin
        if (valid_q[iteration]) begin
          turn_negative_q[iteration+1] <= {TURN_COPIES{next.y < 0}};
        end
      end
    end
  end

  assign cordic_out_valid     = valid_q[STAGES-1];
  assign cordic_out_tag       = work_q[STAGES-1].tag;
  assign cordic_out_angle     = work_q[STAGES-1].z;
  assign cordic_out_magnitude = MAGNITUDE_W'(work_q[STAGES-1].x >>> GUARD_SHIFT);

endmodule
