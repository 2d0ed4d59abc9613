// Upset injection sites of the channelizer
//
// Read twice. Inside the package it gives the site registry and the request tasks. At file scope,
// with ELB_CHAN_UPSET_TAPS defined, it gives the taps bound into every triplicated register and
// every RAM macro. Each tap registers its own path, so the tests need no list of instance names.

`ifdef ELB_CHAN_UPSET_TAPS

// One bit of one copy flipped for one cycle: forced just after an edge and released at the
// falling edge, so the next edge sees the flipped copy once and reloads it from the vote
module elb_chan_upset_tmr_tap #(
    parameter int unsigned WIDTH = 1
) (
    input logic clk
);
  import elb_chan_tb_pkg::*;

  int id;
  logic [WIDTH-1:0] flipped;

  initial id = chan_upset_register($sformatf("%m"), WIDTH, CHAN_UPSET_TMR);

  always begin
    @(chan_upset_go);
    if (chan_upset_target == id) begin
      @(posedge clk);
      #1;
      case (chan_upset_copy)
        0: begin
          flipped = u_copy_a.value_q ^ (WIDTH'(1) << chan_upset_bit);
          force u_copy_a.value_q = flipped;
        end
        1: begin
          flipped = u_copy_b.value_q ^ (WIDTH'(1) << chan_upset_bit);
          force u_copy_b.value_q = flipped;
        end
        default: begin
          flipped = u_copy_c.value_q ^ (WIDTH'(1) << chan_upset_bit);
          force u_copy_c.value_q = flipped;
        end
      endcase
      @(negedge clk);
      case (chan_upset_copy)
        0: release u_copy_a.value_q;
        1: release u_copy_b.value_q;
        default: release u_copy_c.value_q;
      endcase
      chan_upset_done++;
    end
  end
endmodule

// One bit of one word of a RAM macro flipped in place, as a hit in the array would
module elb_chan_upset_ram_tap (
    input logic clk
);
  import elb_chan_tb_pkg::*;

  int id;

  initial id = chan_upset_register($sformatf("%m"), 64 * 32, CHAN_UPSET_RAM);

  always begin
    @(chan_upset_go);
    if (chan_upset_target == id) begin
      @(posedge clk);
      #1;
      RM_IHPSG13_2P_64x32_c2.memory[chan_upset_bit/32][chan_upset_bit%32] =
          ~RM_IHPSG13_2P_64x32_c2.memory[chan_upset_bit/32][chan_upset_bit%32];
      chan_upset_done++;
    end
  end
endmodule

bind elb_tmr_reg_mon elb_chan_upset_tmr_tap #(.WIDTH(WIDTH)) u_chan_upset_tap (.clk(clk));
bind RM_IHPSG13_2P_64x32_c2 elb_chan_upset_ram_tap u_chan_upset_tap (.clk(A_CLK));

`else

typedef enum int {
  CHAN_UPSET_TMR,
  CHAN_UPSET_RAM,
  CHAN_UPSET_DATA
} chan_upset_kind_e;

string chan_upset_paths[$];
int unsigned chan_upset_widths[$];
chan_upset_kind_e chan_upset_kinds[$];

int chan_upset_target = -1;
int unsigned chan_upset_copy;
int unsigned chan_upset_bit;
int unsigned chan_upset_done;
event chan_upset_go;

function automatic int chan_upset_register(string path, int unsigned width, chan_upset_kind_e kind);
  chan_upset_paths.push_back(path);
  chan_upset_widths.push_back(width);
  chan_upset_kinds.push_back(kind);
  return chan_upset_paths.size() - 1;
endfunction

// One request, waited for
task automatic chan_upset_inject(int site, int unsigned copy, int unsigned bit_index);
  int unsigned count_before = chan_upset_done;
  chan_upset_target = site;
  chan_upset_copy = copy;
  chan_upset_bit = bit_index % chan_upset_widths[site];
  ->chan_upset_go;
  for (int unsigned steps = 0; steps < 100 && chan_upset_done == count_before; steps++) #5ns;
  chan_upset_target = -1;
endtask

function automatic void chan_upset_sites(chan_upset_kind_e kind, ref int sites[$]);
  sites.delete();
  foreach (chan_upset_paths[i]) if (chan_upset_kinds[i] == kind) sites.push_back(i);
endfunction

`endif
