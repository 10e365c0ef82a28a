// Ingress client: random packets with random gaps, honouring tready
module bl_tb_client
  import bl_tlm_pkg::*;
#(
    parameter string NAME = "client"
) (
    input  logic          i_clk,
    output logic          o_tvalid,
    input  logic          i_tready,
    output logic [1023:0] o_tdata,
    output logic [127:0]  o_tkeep,
    output logic          o_tlast
);

  typedef enum int unsigned {
    BAD_NONE,
    BAD_SHORT,
    BAD_LONG,
    BAD_HOLE_LAST,
    BAD_HOLE_MIDDLE
  } bad_kind_e;

  // Settings, written by the test
  bit               enable;
  int unsigned      gap_max = 8;          // idle cycles between packets
  int unsigned      beat_gap_percent = 5; // chance of a bubble between beats
  int unsigned      withdraw_percent;     // chance of dropping valid for a cycle while a beat waits
  int unsigned      bad_percent;
  int unsigned      len_min = 64;
  int unsigned      len_max = 9216;
  bit               back_to_back;         // no idle cycle between packets when the gap is zero
  bit               word0_images;         // payload of word 0 copies instead of random bytes
  int unsigned      image_paths = 1;      // member indices that the copies step through
  bl_tlm_scoreboard boards[$];            // every good packet accepted goes to each

  // Results
  longint unsigned  next_id;
  int unsigned      good_accepted;
  int unsigned      bad_accepted;
  longint unsigned  beats_accepted;
  longint unsigned  beats_withdrawn;
  int unsigned      errors;
  string            first_error;

  logic             restart_req;
  bit               in_packet;
  bit               busy;                 // a packet is being offered

  initial begin
    o_tvalid = 1'b0;
    o_tdata = '0;
    o_tkeep = '0;
    o_tlast = 1'b0;
    restart_req = 1'b0;
  end

  function automatic void note_error(string what);
    errors++;
    if (first_error == "") first_error = what;
    $error("%s: %s", NAME, what);
  endfunction

  function automatic int unsigned random_length();
    case ($urandom_range(9))
      0, 1: return $urandom_range(len_min, (len_min + 64 < len_max) ? len_min + 64 : len_max);
      2: return $urandom_range((len_max > len_min + 256) ? len_max - 256 : len_min, len_max);
      default: return $urandom_range(len_min, len_max);
    endcase
  endfunction

  // Copies of a good word 0 (sequence 0x2345, member m, empty report) and 4
  // zero bytes, repeated, with m moving on every fourth copy
  localparam logic [15:0] IMAGE_SEQ = 16'h2345;
  

  function automatic void fill_payload(bl_tlm_pkt pkt, int unsigned len);
    entity_t image;
    jc_t jc = '{cm: 16'd1000, mask: 8'((1 << image_paths) - 1), par: '0};
    for (int unsigned i = 0; i < len; i++) begin
      if (!word0_images) begin
        pkt.data.push_back(8'($urandom));
        continue;
      end
      if (i % 20 == 0) image = overhead0(IMAGE_SEQ, (i / 80) % image_paths, jc);
      pkt.data.push_back(i % 20 < 16 ? image[8*(i%20)+:8] : 8'h00);
    end
  endfunction

  // Abandons the packet in flight, as a client does when the block restarts
  task automatic restart();
    restart_req = 1'b1;
    @(posedge i_clk);
    while (restart_req) @(posedge i_clk);
  endtask

  // Sends one packet, unless a restart cuts it. Valid stays high after the
  // last beat, and the caller drops it unless the next packet follows at once.
  task automatic send(input bl_tlm_pkt pkt, input bad_kind_e bad);
    int unsigned len = pkt.data.size();
    int unsigned beats = (len + 127) / 128;
    busy = 1'b1;
    for (int unsigned b = 0; b < beats; b++) begin
      logic [1023:0] data = '0;
      logic [127:0] keep = '0;
      for (int unsigned i = 0; i < 128; i++) begin
        if (b * 128 + i < len) begin
          data[8*i+:8] = pkt.data[b*128+i];
          keep[i] = 1'b1;
        end else begin
          data[8*i+:8] = 8'($urandom);
        end
      end
      // the hole sits below the last byte, or the beat would only be shorter
      if (bad == BAD_HOLE_LAST && b == beats - 1) keep[$urandom_range(0, (len - 1) % 128 - 1)] = 1'b0;
      if (bad == BAD_HOLE_MIDDLE && b == 0) keep[$urandom_range(0, 127)] = 1'b0;

      while (b > 0 && beat_gap_percent > 0 && $urandom_range(99) < beat_gap_percent) begin
        o_tvalid <= 1'b0;
        o_tdata <= {32{$urandom}};
        @(posedge i_clk);
        if (restart_req) begin
          busy = 1'b0;
          return;
        end
      end
      o_tvalid <= 1'b1;
      o_tdata <= data;
      o_tkeep <= keep;
      o_tlast <= (b == beats - 1);
      in_packet = 1'b1;
      // a beat counts as taken only if valid was really high
      do begin
        @(posedge i_clk);
        if (restart_req) begin
          busy = 1'b0;
          return;
        end

        // The interface lets a client take back a beat that is not taken yet
        if (o_tvalid === 1'b1 && i_tready !== 1'b1 && withdraw_percent > 0 &&
            $urandom_range(99) < withdraw_percent) begin
          beats_withdrawn++;
          o_tvalid <= 1'b0;
          o_tdata <= {32{$urandom}};
          o_tkeep <= {4{$urandom}};
          o_tlast <= 1'($urandom);
          @(posedge i_clk);
          if (restart_req) begin
            busy = 1'b0;
            return;
          end
          o_tvalid <= 1'b1;
          o_tdata <= data;
          o_tkeep <= keep;
          o_tlast <= (b == beats - 1);
        end
      end while (i_tready !== 1'b1 || o_tvalid !== 1'b1);
      beats_accepted++;
    end
    in_packet = 1'b0;
    busy = 1'b0;
    if (bad != BAD_NONE) begin
      bad_accepted++;
    end else begin
      good_accepted++;
      foreach (boards[i]) boards[i].expect_pkt(pkt);
    end
  endtask

  // A packet that the block must drop whole
  function automatic bl_tlm_pkt bad_packet(input bad_kind_e kind);
    bl_tlm_pkt pkt = new();
    int unsigned len;
    case (kind)
      BAD_SHORT: len = $urandom_range(1, 63);
      BAD_LONG: len = $urandom_range(9217, 9600);
      BAD_HOLE_MIDDLE: len = $urandom_range(129, 9216);
      default: begin
        do len = $urandom_range(64, 9216);
        while ((len - 1) % 128 == 0);
      end
    endcase
    repeat (len) pkt.data.push_back(8'($urandom));
    return pkt;
  endfunction

  // Traffic loop: runs while enable is set
  initial begin
    bit follow_on;
    follow_on = 1'b0;
    forever begin
      bl_tlm_pkt pkt;
      bad_kind_e bad;
      int unsigned gap;
      bad = BAD_NONE;
      if (!follow_on) @(posedge i_clk);
      follow_on = 1'b0;
      if (restart_req) begin
        o_tvalid <= 1'b0;
        in_packet = 1'b0;
        restart_req = 1'b0;
        continue;
      end
      if (!enable || busy) continue;
      busy = 1'b1;
      if (bad_percent > 0 && $urandom_range(99) < bad_percent) begin
        bad = bad_kind_e'($urandom_range(int'(BAD_SHORT), int'(BAD_HOLE_MIDDLE)));
        pkt = bad_packet(bad);
      end else begin
        pkt = new();
        fill_payload(pkt, random_length());
        pkt.id = next_id++;
      end
      send(pkt, bad);
      busy = 1'b0;
      if (restart_req) begin
        o_tvalid <= 1'b0;
        in_packet = 1'b0;
        restart_req = 1'b0;
        continue;
      end
      gap = $urandom_range(0, gap_max);

      // Drop valid only when no packet follows in this time step. Verilator
      // commits a drop and a raise of one signal from this process in the
      // wrong order, so valid stayed low after the first back-to-back packet.
      follow_on = back_to_back && gap == 0 && enable;
      if (!follow_on) o_tvalid <= 1'b0;
      repeat (gap) @(posedge i_clk);
    end
  end

  // Offers a packet from the cycle after the call's edge, as the first
  // transfer after a reset; the traffic loop must be disabled
  task automatic send_one(input int unsigned len);
    bl_tlm_pkt pkt = new();
    repeat (len) pkt.data.push_back(8'($urandom));
    pkt.id = next_id++;
    send(pkt, BAD_NONE);
    o_tvalid <= 1'b0;
  endtask

endmodule
