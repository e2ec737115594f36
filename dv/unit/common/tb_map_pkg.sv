// Schedule map helpers

package tb_map_pkg;

  // Maps from an edge to what is due at it
  class tb_map #(
      type VALUE = int,
      type KEY = int
  );
    // Drop every entry due after the limit edge
    static function void drop_after(ref VALUE map[KEY], input KEY limit);
      KEY keys[$];
      foreach (map[k]) if (k > limit) keys.push_back(k);
      foreach (keys[i]) map.delete(keys[i]);
    endfunction
  endclass

endpackage
