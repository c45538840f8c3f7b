// ============================================================================
// aks_ecmp_tb_feed.svh
// Scripted request stream with holes for the stream source
// ============================================================================

// One item per cycle in which the source may drive a new beat: a request, or
// a hole in which it drives none. With the request stream ready, items map to
// cycles one for one.
class aks_ecmp_tb_feed extends aks_bfm_pkg::aks_bfm_feed #(TB_REQ_DATA_W, TB_REQ_USER_W);

  typedef struct {
    bit         hole;
    req_bits_t  data;
    user_bits_t user;
  } item_t;

  item_t        items    [$];
  logic  [15:0] next_tag;

  function new();
    next_tag = '0;
  endfunction

  virtual function bit next(output logic [TB_REQ_DATA_W-1:0] data,
                            output logic [TB_REQ_USER_W-1:0] user);
    item_t item;
    data = '0;
    user = '0;
    if (items.size() == 0) return 0;
    item = items.pop_front();
    if (item.hole) return 0;
    data = item.data;
    user = item.user;
    return 1;
  endfunction

  // Tags count up, so that a lost or reordered result shows in its tag
  function void push_request(flow_t flow, int unsigned group);
    item_t item;
    item.hole = 0;
    item.data = request_data(flow);
    item.user = request_user(group, next_tag);
    next_tag++;
    items.push_back(item);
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
