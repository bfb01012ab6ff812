// =============================================================================
// dmg_lb_registry.svh : loopback tests by name
// =============================================================================

function automatic dmg_lb_test make_lb_test(string name, dmg_lb_env env);
  dmg_lb_wp_change      wp_change;
  dmg_lb_pauses         pauses;
  dmg_lb_sync_set       sync_set;
  dmg_lb_tx_reset       tx_reset;
  dmg_lb_resets         resets;
  dmg_lb_info_errors    info_errors;
  dmg_lb_enc_enable     enc_enable;
  dmg_lb_j_change       j_change;
  dmg_lb_z_sweep        z_sweep;
  dmg_lb_z_back_to_back z_back_to_back;
  dmg_lb_cutoff         cutoff;
  dmg_lb_record         record;
  dmg_lb_replay         replay;
  dmg_lb_punct_family   punct_family;
  dmg_lb_punct_mix      punct_mix;
  dmg_lb_punct_change   punct_change;
  case (name)
    "lb_wp_change":      begin wp_change      = new(env); return wp_change;      end
    "lb_pauses":         begin pauses         = new(env); return pauses;         end
    "lb_sync_set":       begin sync_set       = new(env); return sync_set;       end
    "lb_tx_reset":       begin tx_reset       = new(env); return tx_reset;       end
    "lb_resets":         begin resets         = new(env); return resets;         end
    "lb_info_errors":    begin info_errors    = new(env); return info_errors;    end
    "lb_enc_enable":     begin enc_enable     = new(env); return enc_enable;     end
    "lb_j_change":       begin j_change       = new(env); return j_change;       end
    "lb_z_sweep":        begin z_sweep        = new(env); return z_sweep;        end
    "lb_z_back_to_back": begin z_back_to_back = new(env); return z_back_to_back; end
    "lb_cutoff":         begin cutoff         = new(env); return cutoff;         end
    "lb_record":         begin record         = new(env); return record;         end
    "lb_replay":         begin replay         = new(env); return replay;         end
    "lb_punct_family":   begin punct_family   = new(env); return punct_family;   end
    "lb_punct_mix":      begin punct_mix      = new(env); return punct_mix;      end
    "lb_punct_change":   begin punct_change   = new(env); return punct_change;   end
    default:             return null;
  endcase
endfunction
