"""AP-lite top-level tests"""

from tb import topsuite

topsuite.add_tests(globals(), topsuite.LITE)
