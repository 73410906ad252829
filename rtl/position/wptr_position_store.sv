// Position ways, valid words and level sums, read from stage 15 and written from stage 23.
module wptr_position_store
  import wptr_pkg::*;
  import wptr_position_pkg::*;
#(
    parameter  int unsigned BUCKETS        = POSITION_BUCKETS,
    localparam int unsigned INIT_ADDRESS_W = $clog2(INIT_SWEEP_CYCLES)
) (
    input  logic                                                     clk,
    input  logic                                                     init_active,
    input  logic             [INIT_ADDRESS_W-1:0]                    init_address,
    input  logic                                                     read_enable_s15,
    input  position_place_t                                          place_s15,
    output position_way_t    [       CHOICES-1:0][POSITION_WAYS-1:0] ways_s18,
    output logic             [       CHOICES-1:0][ VALID_WORD_W-1:0] valid_words_s18,
    output open_notional_t                                           account_open_s18,
    output open_notional_t                                           group_open_s18,
    output open_notional_t                                           firm_open_s18,
    input  logic                                                     commit_write_s23,
    input  logic                                                     way_write_s23,
    input  logic             [       CHOICES-1:0]                    word_write_s23,
    input  position_commit_t                                         commit_s23
);

  localparam int unsigned WAY_DATA_W = $bits(position_way_t);
  localparam int unsigned BUCKET_ADDRESS_W = $clog2(BUCKETS);
  localparam int unsigned WORDS = BUCKETS / WORD_BUCKETS;
  localparam int unsigned WORD_W = $clog2(WORDS);

  logic unused_commit_valid;  // the write enables carry it

  assign unused_commit_valid = commit_s23.valid;

  // POSITION WAYS
  position_way_t way_write_data;

  assign way_write_data = '{key: commit_s23.place.key, amounts: commit_s23.view.entry.amounts};

  for (genvar choice = 0; choice < CHOICES; choice++) begin : g_choice
    for (genvar way = 0; way < POSITION_WAYS; way++) begin : g_way
      logic write_enable;
      logic [WAY_DATA_W-1:0] read_data;

      assign write_enable = commit_write_s23 && way_write_s23 &&
          commit_s23.view.entry.choice == 1'(choice) && commit_s23.view.entry.way == WAY_W'(way);

      wptr_ram_1r1w #(
          .DEPTH         (BUCKETS),
          .WIDTH         (WAY_DATA_W),
          .READ_LATENCY  (READ_LATENCY),
          .INPUT_REGISTER(1'b1)
      ) u_ways (
          .clk          (clk),
          .read_enable  (read_enable_s15),
          .read_address (place_s15.buckets[choice][BUCKET_ADDRESS_W-1:0]),
          .read_data    (read_data),
          .write_enable (write_enable),
          .write_address(commit_s23.place.buckets[choice][BUCKET_ADDRESS_W-1:0]),
          .write_data   (way_write_data)
      );

      assign ways_s18[choice][way] = position_way_t'(read_data);
    end

    // VALID WORDS
    logic word_init;
    logic word_write_enable;
    logic [WORD_ADDRESS_W-1:0] word_write_address;
    logic [WORD_ADDRESS_W-1:0] word_read_address;
    logic [VALID_WORD_W-1:0] word_write_data;

    assign word_init = init_active && init_address < INIT_ADDRESS_W'(WORDS);
    assign word_write_enable = word_init || (commit_write_s23 && word_write_s23[choice]);
    assign word_write_address = init_active ? init_address[WORD_ADDRESS_W-1:0] : word_address(
        commit_s23.place.buckets[choice]
    );
    assign word_read_address = word_address(place_s15.buckets[choice]);
    assign word_write_data = init_active ? '0 : commit_s23.view.valid_words[choice];

    wptr_ram_1r1w #(
        .DEPTH         (WORDS),
        .WIDTH         (VALID_WORD_W),
        .READ_LATENCY  (READ_LATENCY),
        .INPUT_REGISTER(1'b1)
    ) u_valid_words (
        .clk          (clk),
        .read_enable  (read_enable_s15),
        .read_address (word_read_address[WORD_W-1:0]),
        .read_data    (valid_words_s18[choice]),
        .write_enable (word_write_enable),
        .write_address(word_write_address[WORD_W-1:0]),
        .write_data   (word_write_data)
    );
  end

  // LEVEL SUMS
  logic account_write;
  logic group_write;
  logic firm_write;

  assign account_write = init_active || commit_write_s23;
  assign group_write = (init_active && init_address < INIT_ADDRESS_W'(GROUPS)) || commit_write_s23;
  assign firm_write = (init_active && init_address < INIT_ADDRESS_W'(FIRMS)) || commit_write_s23;

  wptr_ram_1r1w #(
      .DEPTH         (ACCOUNTS),
      .WIDTH         (OPEN_NOTIONAL_W),
      .READ_LATENCY  (READ_LATENCY),
      .INPUT_REGISTER(1'b1)
  ) u_account_open (
      .clk          (clk),
      .read_enable  (read_enable_s15),
      .read_address (place_s15.key.account),
      .read_data    (account_open_s18),
      .write_enable (account_write),
      .write_address(init_active ? init_address[ACCOUNT_W-1:0] : commit_s23.place.key.account),
      .write_data   (init_active ? '0 : commit_s23.view.account_open)
  );

  wptr_ram_1r1w #(
      .DEPTH         (GROUPS),
      .WIDTH         (OPEN_NOTIONAL_W),
      .READ_LATENCY  (READ_LATENCY),
      .INPUT_REGISTER(1'b1)
  ) u_group_open (
      .clk          (clk),
      .read_enable  (read_enable_s15),
      .read_address (place_s15.group),
      .read_data    (group_open_s18),
      .write_enable (group_write),
      .write_address(init_active ? init_address[GROUP_W-1:0] : commit_s23.place.group),
      .write_data   (init_active ? '0 : commit_s23.view.group_open)
  );

  wptr_ram_1r1w #(
      .DEPTH         (FIRMS),
      .WIDTH         (OPEN_NOTIONAL_W),
      .READ_LATENCY  (READ_LATENCY),
      .INPUT_REGISTER(1'b1)
  ) u_firm_open (
      .clk          (clk),
      .read_enable  (read_enable_s15),
      .read_address (place_s15.firm),
      .read_data    (firm_open_s18),
      .write_enable (firm_write),
      .write_address(init_active ? init_address[FIRM_W-1:0] : commit_s23.place.firm),
      .write_data   (init_active ? '0 : commit_s23.view.firm_open)
  );

endmodule
