// ============================================================================
// hsm_mirror_digest_if.sv : boundaries and digests between the mirror units
// ============================================================================

interface hsm_mirror_digest_if;

  import hsm_pkg::*;

  // Boundary into the digest unit's boundary queue: at the release of the
  // interval's last record or at an idle close (primary), or when a
  // BOUNDARY beat is accepted (standby)
  logic          boundary_valid;
  logic          boundary_ready;
  mir_boundary_t boundary;

  // Own digest to the mirror-out queue (primary)
  logic          own_valid;
  logic          own_ready;
  mir_digest_t   own;

  // Received DIGEST beat into the received-digest queue (standby)
  logic          received_valid;
  logic          received_ready;
  mir_digest_t   received;

  modport mirror(
      output boundary_valid,
      input boundary_ready,
      output boundary,
      input own_valid,
      output own_ready,
      input own,
      output received_valid,
      input received_ready,
      output received
  );

  modport digest(
      input boundary_valid,
      output boundary_ready,
      input boundary,
      output own_valid,
      input own_ready,
      output own,
      input received_valid,
      output received_ready,
      input received
  );

endinterface
