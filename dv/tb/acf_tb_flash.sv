// Flash-channel model: builds every read pass from its codeword and error pattern and streams it
module acf_tb_flash #(
    parameter int MAX_ITEMS  = 16384,
    parameter int MAX_IMAGES = 16384,
    parameter int MAX_WORDS  = 1 << 18
) (
    input  logic        clk,
    input  logic        rst_n,
    input  int          gap_percent,
    // Stream
    output logic [31:0] tdata,
    output logic        tvalid,
    input  logic        tready,
    output logic        tlast,
    output logic [10:0] tuser,
    // Beat being presented
    output int          beat_item,
    output int          beat_index,
    output logic        beat_stray,
    // Gate of the next item: its command must have been accepted, and a command that
    // turned out INVALID on a live tag has its passes skipped
    output int          gate_job,
    input  logic        gate_open,
    output int          skip_job,
    input  logic        gate_skip
);

  localparam int NONE = 'hFFFF;

  // Case data
  int item_image[MAX_ITEMS];
  int item_read[MAX_ITEMS];
  int item_tuser[MAX_ITEMS];
  int item_beats[MAX_ITEMS];
  int item_tlast_at[MAX_ITEMS];
  int item_first[MAX_ITEMS];
  int item_gate[MAX_ITEMS];
  int item_skip_owner[MAX_ITEMS];
  int item_stray_from[MAX_ITEMS];
  int item_offset[MAX_ITEMS];
  int image_base[MAX_IMAGES];
  int image_words[MAX_IMAGES];
  logic [31:0] image_mem[MAX_WORDS];
  int item_count = 0;

  int released;
  int next_item;
  int next_beat;
  int errors;
  int after_reset_item;

  function automatic void load(input string dir);
    int fd;
    int count;
    int fields[11];
    released = 0;
    next_item = 0;
    next_beat = 0;
    fd = $fopen({dir, "/items.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/items.txt", dir);
    count = 0;
    while ($fscanf(
        fd,
        "%h %h %h %h %h %h %h %h %h %h %h\n",
        fields[0],
        fields[1],
        fields[2],
        fields[3],
        fields[4],
        fields[5],
        fields[6],
        fields[7],
        fields[8],
        fields[9],
        fields[10]
    ) == 11) begin
      if (count >= MAX_ITEMS) $fatal(1, "too many input passes in the case");
      item_image[count] = fields[1];
      item_read[count] = fields[2];
      item_tuser[count] = fields[3];
      item_beats[count] = fields[4];
      item_tlast_at[count] = fields[5];
      item_first[count] = fields[6];
      item_gate[count] = fields[7];
      item_skip_owner[count] = fields[8];
      item_stray_from[count] = fields[9];
      item_offset[count] = fields[10];
      count++;
    end
    $fclose(fd);
    item_count = count;
    fd = $fopen({dir, "/images.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/images.txt", dir);
    count = 0;
    while ($fscanf(
        fd, "%h %h\n", fields[0], fields[1]
    ) == 2) begin
      if (count >= MAX_IMAGES) $fatal(1, "too many images in the case");
      image_base[count]  = fields[0];
      image_words[count] = fields[1];
      count++;
    end
    $fclose(fd);
    $readmemh({dir, "/image.hex"}, image_mem);
  endfunction

  // Release every item up to and including last to the stream
  function automatic void release_items(input int last);
    if (last + 1 > item_count) $fatal(1, "release of item %0d beyond the case", last);
    if (last + 1 > released) released = last + 1;
  endfunction

  // Item whose first beat goes on the stream in the first cycle after the reset being applied.
  // It is presented ahead of its command's handshake, so it bypasses the gate.
  function automatic void present_after_reset(input int item);
    if (item != released || item >= item_count) begin
      $fatal(1, "first beat after reset names item %0d, but the next item is %0d", item, released);
    end
    after_reset_item = item;
  endfunction

  function automatic logic idle();
    return next_item >= released && !tvalid && after_reset_item == NONE;
  endfunction

  // Read r of the image: codeword xor error pattern r; beats past the image carry junk
  function automatic logic [31:0] pass_word(input int item, input int beat);
    int image;
    int base;
    int words;
    image = item_image[item];
    base  = image_base[image];
    words = image_words[image];
    if (beat >= words) return $urandom();
    return image_mem[base+beat] ^ image_mem[base+(item_read[item]+1)*words+beat];
  endfunction

  assign gate_job = next_item < released ? item_gate[next_item] : NONE;
  assign skip_job = next_item < released ? item_skip_owner[next_item] : NONE;

  initial begin
    released = 0;
    next_item = 0;
    next_beat = 0;
    errors = 0;
    after_reset_item = NONE;
    tvalid = 1'b0;
    tdata = '0;
    tlast = 1'b0;
    tuser = '0;
    beat_item = -1;
    beat_index = -1;
    beat_stray = 1'b0;
  end

  task automatic present_beat();
    tvalid <= 1'b1;
    tdata  <= pass_word(next_item, item_offset[next_item] + next_beat);
    tlast  <= next_beat == item_tlast_at[next_item];
    if (next_beat == 0 && item_first[next_item] != 0) begin
      tuser <= 11'(item_tuser[next_item]);
    end else begin
      tuser <= {1'b0, 10'($urandom())};
    end
    beat_item  <= next_item;
    beat_index <= next_beat;
    beat_stray <= next_beat >= item_stray_from[next_item];
    next_beat++;
    if (next_beat == item_beats[next_item]) begin
      next_item++;
      next_beat = 0;
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      // Passes released before the reset are never sent
      next_item = released;
      next_beat = 0;
      tvalid <= 1'b0;
      beat_item <= -1;

      // Presented again at every reset edge after the request, which may be made before or after
      // this block runs at an edge. The beat is then on the port in the first cycle after reset.
      if (after_reset_item != NONE) begin
        release_items(after_reset_item);
        next_item = after_reset_item;
        present_beat();
      end
    end else begin
      after_reset_item = NONE;
      if (!tvalid || tready) begin
        tvalid <= 1'b0;
        beat_item <= -1;
        tdata <= $urandom();
        tuser <= 11'($urandom());
        tlast <= 1'($urandom());
        if (next_item < released && (item_gate[next_item] == NONE || gate_open)) begin
          if (item_skip_owner[next_item] != NONE && gate_skip) begin
            next_item++;
            next_beat = 0;
          end else if ($urandom_range(99) >= gap_percent) begin
            present_beat();
          end
        end
      end
    end
  end

endmodule
