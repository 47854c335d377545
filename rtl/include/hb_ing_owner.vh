// Ring owner check of the ingest read ports, included after hb_defs.vh
// Included inside a module body, so it has no include guard.

// slot stored under the reader's epoch
function hb_ing_tag_ok;
  input [HB_NUM_STREAMS*HB_RING_ROUNDS-1:0] stored;
  input [HB_NUM_STREAMS*HB_EPOCH_W-1:0] epoch;
  input [HB_STREAM_W-1:0] stream;
  input [HB_RING_W-1:0] slot;
  input [HB_EPOCH_W-1:0] reader_epoch;
  begin
    hb_ing_tag_ok = stored[{stream, slot}] &&
        (epoch[stream*HB_EPOCH_W+:HB_EPOCH_W] == reader_epoch);
  end
endfunction
