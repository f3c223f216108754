#pragma once

namespace lbn {

class Harness;

// Counts the test plan's cases as they show at the ports of the group and
// writes them beside the coverage data when the program ends.
void attach_cover_points(Harness& h);

}  // namespace lbn
