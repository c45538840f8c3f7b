// ============================================================================
// aks_acl_tb_feed.svh
// Scripted key stream with holes for the stream source
// ============================================================================

// One item per cycle in which the source may drive a new beat: a key, or a
// hole in which it drives none. With the key stream ready, items map to
// cycles one for one, which places bubbles at known points.
class aks_acl_tb_feed extends aks_bfm_pkg::aks_bfm_feed #(KEY_DATA_W, KEY_USER_W);

  typedef struct {
    bit         hole;
    key_bits_t  data;
    user_bits_t user;
  } item_t;

  item_t                       items           [$];
  logic            [TAG_W-1:0] next_tag;
  longint unsigned             queued;
  longint unsigned             holes_taken;
  longint unsigned             last_hole_cycle;

  function new();
    next_tag = '0;
    queued = 0;
    holes_taken = 0;
  endfunction

  virtual function bit next(output logic [KEY_DATA_W-1:0] data, output logic [KEY_USER_W-1:0] user);
    item_t item;
    data = '0;
    user = '0;
    if (items.size() == 0) return 0;
    item = items.pop_front();
    if (item.hole) begin
      holes_taken++;
      last_hole_cycle = cycle;
      return 0;
    end
    data = item.data;
    user = item.user;
    return 1;
  endfunction

  // Tags count up, so that a lost or reordered result shows in its tag
  function void push_key(key_bits_t data, int unsigned length);
    item_t     item;
    key_user_t user;
    user.tag = next_tag;
    user.length = LENGTH_W'(length);
    next_tag++;
    item.hole = 0;
    item.data = data;
    item.user = user;
    items.push_back(item);
    queued++;
  endfunction

  function void push_hole(int unsigned count = 1);
    item_t item;
    item = '{1'b1, '0, '0};
    repeat (count) items.push_back(item);
  endfunction

  function int unsigned pending();
    return items.size();
  endfunction

  function void clear();
    items.delete();
  endfunction

endclass
