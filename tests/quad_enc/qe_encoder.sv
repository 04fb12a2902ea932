// Incremental encoder model of the outside world, written from doc/quad_enc.rst: the disk's
// ideal position in counts (quarter cycles) gives A, B (A leads B counting up: 00, 10, 11, 01)
// and Z; the ideal counter beside it is what a perfect 4X counter shows for the same motion.
class qe_encoder;

  // Physical position of the disk in counts, and the index track: Z is high while
  // (position - z_offset) mod z_rev lies in 0 .. z_width-1 (z_rev = 0: no index).
  longint phys;
  int     z_rev;
  int     z_offset;
  int     z_width;

  // Pin levels the encoder drives.
  bit     a;
  bit     b;
  bit     z;

  // Ideal counter, from the motion alone: the net of the legal counts, the number of legal
  // counts and of illegal jumps since the bench last cleared them.
  longint counted;
  longint edges;
  longint jumps;

  function new();
    phys = 0;
    z_rev = 0;
    z_offset = 0;
    z_width = 1;
    counted = 0;
    edges = 0;
    jumps = 0;
    update();
  endfunction

  static function longint pmod(longint value, longint modulus);
    longint rem;
    rem = value % modulus;
    return (rem < 0) ? rem + modulus : rem;
  endfunction

  // Quadrature state of a position: 0 -> 00, 1 -> 10, 2 -> 11, 3 -> 01 ({A, B}).
  static function bit [1:0] quad_state(longint position);
    case (pmod(
        position, 4
    ))
      0: return 2'b00;
      1: return 2'b10;
      2: return 2'b11;
      default: return 2'b01;
    endcase
  endfunction

  function void update();
    bit [1:0] ab;
    ab = quad_state(phys);
    a  = ab[1];
    b  = ab[0];
    z  = (z_rev > 0) && (pmod(phys - z_offset, z_rev) < z_width);
  endfunction

  // One count up (+1) or down (-1): one edge on A or on B.
  function void move(int direction);
    phys += direction;
    counted += direction;
    edges++;
    update();
  endfunction

  // A jump of two counts in one instant: A and B change together, which no counter can
  // decode; the ideal counter does not move.
  function void jump(int direction);
    phys += 2 * direction;
    jumps++;
    update();
  endfunction

  // Place the disk at a position without motion (before the axis is enabled).
  function void place(longint position);
    phys = position;
    update();
  endfunction

  function void clear_counts();
    counted = 0;
    edges   = 0;
    jumps   = 0;
  endfunction

endclass
